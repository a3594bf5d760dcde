The registers are 32 bits wide on APB4. The link layer registers at 0x000 to
0x034 follow the CXL.cache/CXL.mem link layer registers of the reference
document (Link Layer Registers), and each of their 64-bit registers is two
words, the low word at the lower offset. The block's own registers start at
0x040. ``sw/jy_c2c_regs.h`` gives every offset, shift, mask and reset value
below for software.

An access completes without wait states. A read returns the value that the
register holds in the setup phase of the access, so a status bit or counter
that changes at the end of the setup phase or in the access phase shows its
earlier value. An access to an offset not listed here, or any access while the
functional reset is asserted or about to be (an access phase that ends after
the first clock edge that samples ``rst_ni`` low), completes with ``pslverr_o``
high, reads as zero and changes nothing. An access phase that no setup phase
precedes, which APB4 does not allow, is refused in the same way. Byte strobes
select the bytes a write changes. Bits not listed read as zero and ignore
writes.

Access types
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Access
     - Behaviour
   * - RO
     - Read only. Writes are ignored.
   * - RW
     - Read and write. Reset by ``rst_ni`` and ``por_rst_ni``.
   * - RWS
     - Read and write, sticky. Reset only by ``por_rst_ni``, so the value
       survives ``rst_ni`` and LL_Reset.
   * - RW1C
     - Set by hardware, cleared by writing 1. A hardware set in the same cycle
       as the clear wins. Reset by ``rst_ni`` and ``por_rst_ni``.
   * - RW1CS
     - As RW1C, but sticky: reset only by ``por_rst_ni``, and hardware logs
       an event only while the block is out of reset.
   * - SC
     - Self-clearing. Writing 1 starts an action and the bit returns to 0 by
       itself. Writing 0 has no effect.
   * - WO
     - Write only. A write is passed on, and the register reads as zero.

.. _register-map:

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - Offset
     - Name
     - Contents
   * - 0x000, 0x004
     - LL_CAP
     - Link layer capability and values received from the far end
   * - 0x008, 0x00C
     - LL_CTRL
     - LL_Reset, stall bits, INIT_State, retry buffer use
   * - 0x010, 0x014
     - RX_CRD_CTRL
     - Receive credits advertised at initialization
   * - 0x018, 0x01C
     - RX_CRD_RET
     - Receive credits waiting to be returned
   * - 0x020, 0x024
     - TX_CRD
     - Transmit credits available
   * - 0x028, 0x02C
     - ACK_TIMER
     - Ack Force Threshold and flush timer
   * - 0x030, 0x034
     - DEFEATURE
     - MDH Disable
   * - 0x040
     - LINK_STATUS
     - Link, link layer and training state
   * - 0x044
     - LANE_STATUS
     - Receive lock per physical lane
   * - 0x048
     - LANE_GOOD
     - Lanes found good by training
   * - 0x04C to 0x054
     - LANE_MAP0 to LANE_MAP2
     - Physical lane of each logical lane
   * - 0x058
     - ERR_STATUS
     - First uncorrectable error
   * - 0x05C
     - ERR_INFO
     - Details of the first uncorrectable error
   * - 0x060
     - CORR_STATUS
     - Correctable events
   * - 0x064
     - PROTO_STATUS
     - Protocol errors that do not take the link down
   * - 0x068
     - IRQ_ENABLE
     - Interrupt enables
   * - 0x06C
     - IRQ_STATUS
     - Interrupt sources
   * - 0x070 to 0x084
     - CNT_CRC to CNT_DEGRADE
     - Event counters
   * - 0x088
     - BUILD_CONFIG
     - Build options
   * - 0x08C
     - TRAIN_CTRL
     - Retrain request and lane disable
   * - 0x090
     - CNT_TRAIN_RESTART
     - Training restarts after a time limit
   * - 0x094
     - FLIT_MODE
     - 256-byte flit enable, capability and mode in use
   * - 0x098, 0x09C
     - CNT_FEC_CORR, CNT_FEC_UNCORR
     - FEC counters
   * - 0x0A0
     - FEC_LOG
     - First flit that the FEC corrected or could not correct
   * - 0x100
     - IDE_CTRL
     - Start, slot and required encryption
   * - 0x104
     - IDE_EPOCH
     - Epoch length and idle-close time
   * - 0x108
     - IDE_STATUS
     - Keys in use, fresh slots, refused writes
   * - 0x10C
     - IDE_LOG
     - Unverified epoch
   * - 0x110
     - CNT_IDE_TAGS
     - Tags that matched at the receiver
   * - 0x120 to 0x13C
     - TX_KEY0
     - Transmit key slot 0, words 0 to 7
   * - 0x140 to 0x15C
     - TX_KEY1
     - Transmit key slot 1
   * - 0x160 to 0x17C
     - RX_KEY0
     - Receive key slot 0
   * - 0x180 to 0x19C
     - RX_KEY1
     - Receive key slot 1

Link layer registers
~~~~~~~~~~~~~~~~~~~~

.. list-table:: LL_CAP (0x000 low word, 0x004 high word)
   :header-rows: 1
   :widths: 12 28 10 14 36

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 3:0
     - Link Version Supported
     - RO
     - 1
     - Version sent in INIT.Param
   * - 7:4
     - Link Version Received
     - RO
     - 0
     - Version in the last INIT.Param received
   * - 15:8
     - LLR Wrap Value Supported
     - RO
     - LLRB_DEPTH − 1
     - LLRB_DEPTH − 1 in either flit mode (0xFF in the default build). In the
       256-byte mode INIT.Param carries LLRB_DEPTH / 4 − 1.
   * - 23:16
     - LLR Wrap Value Received
     - RO
     - 0
     - Wrap value in the last INIT.Param received
   * - 28:24
     - Num_Retry Received
     - RO
     - 0
     - From the last Retry.Req received
   * - 33:29
     - Num_Phy_Reinit Received
     - RO
     - 0
     - From the last Retry.Req received (bits 31:29 of the low word and
       1:0 of the high word)
   * - 41:34
     - Wr_Ptr Received
     - RO
     - 0
     - From the last Retry.Ack received
   * - 49:42
     - Echo_Eseq Received
     - RO
     - 0
     - From the last Retry.Ack received
   * - 57:50
     - Num_Free_Buf Received
     - RO
     - 0
     - From the last Retry.Ack received
   * - 58
     - No_LL_Reset_Support
     - RO
     - 0
     - LL_Reset is supported

The received values follow the link layer. They are cleared with it after an
uncorrectable error, on LL_Reset and when the far end announces a fresh link
layer, and are taken again from the next INIT.Param, Retry.Req and Retry.Ack.

.. list-table:: LL_CTRL (0x008, 0x00C reads zero)
   :header-rows: 1
   :widths: 12 28 10 14 36

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0
     - LL_Reset
     - SC
     - 0
     - Writing 1 takes the link down, retrains the lanes and reinitializes
       the link layer without a reset. The bit reads 1 until the link layer
       reset has started and finished (LINK_STATUS.LL_RESET_BUSY has risen
       and fallen).
   * - 1
     - LL_Init_Stall
     - RWS
     - 0
     - Holds INIT.Param back while set
   * - 2
     - LL_Crd_Stall
     - RWS
     - 0
     - Holds the initial credit grant back while set
   * - 4:3
     - INIT_State
     - RO
     - 0
     - 0 NOT_RDY_FOR_INIT, 1 PARAM_EX, 2 CRD_RETURN_STALL, 3 INIT_DONE
   * - 12:5
     - LL_Retry_Buffer_Consumed
     - RO
     - 0
     - Replay buffer entries holding unacknowledged flits

.. list-table:: RX_CRD_CTRL (0x010, 0x014)
   :header-rows: 1
   :widths: 12 28 10 14 36

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 9:0
     - Cache Req Credits
     - RWS
     - 32
     - Snoop credits advertised
   * - 19:10
     - Cache Rsp Credits
     - RWS
     - 64
     - GO credits advertised
   * - 29:20
     - Cache Data Credits
     - RWS
     - 64
     - Read data credits advertised
   * - 39:30
     - Mem Req_Rsp Credits
     - RWS
     - 128
     - Memory request credits advertised (bits 31:30 of the low word and
       7:0 of the high word)
   * - 49:40
     - Mem Data Credits
     - RWS
     - 128
     - Write credits advertised

The reset values are the receive queue depths. A field reads back as written,
but the block never advertises more than the reset value, so a larger value
acts as the reset value. The values take effect at the next credit grant of
link initialization. With ``CACHE_EN`` at 0 the three cache fields read 0 and
ignore writes, and the low word resets to 0x00000000. The low word otherwise
resets to 0x04010020 and the high word to 0x00008020.

RX_CRD_RET (0x018, 0x01C) and TX_CRD (0x020, 0x024) have the same layout and
are RO with reset value 0. RX_CRD_RET shows the credits each receive queue has
freed and not yet returned. TX_CRD shows the credits the far end has granted
and that have not been used.

.. list-table:: ACK_TIMER (0x028, 0x02C reads zero)
   :header-rows: 1
   :widths: 12 28 10 14 36

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 7:0
     - Ack Force Threshold
     - RWS
     - 0x10
     - Acknowledgments gathered before an LLCRD is forced
   * - 17:8
     - Ack or CRD Flush Timer
     - RWS
     - 0x20
     - Idle cycles before pending acknowledgments or credits are flushed

.. list-table:: DEFEATURE (0x030, 0x034 reads zero)
   :header-rows: 1
   :widths: 12 28 10 14 36

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0
     - MDH Disable
     - RWS
     - 0
     - Disables several data headers in one flit. The value takes effect
       when ``rst_ni`` next ends (LINK_STATUS.MDH_DISABLED shows the value in
       effect). LL_Reset does not apply it. Program both ends alike.

.. _block-registers:

Block registers
~~~~~~~~~~~~~~~

Every register in this group resets to 0, except BUILD_CONFIG and
FLIT_MODE.FLIT256_CAP, which show the build, and LANE_MAP0 to LANE_MAP2.

.. list-table:: LINK_STATUS (0x040)
   :header-rows: 1
   :widths: 12 28 10 50

   * - Bits
     - Field
     - Access
     - Meaning
   * - 0
     - LINK_UP
     - RO
     - Training has finished and the flit stream runs
   * - 1
     - LL_ACTIVE
     - RO
     - INIT.Param has been exchanged both ways
   * - 2
     - DRAIN_BUSY
     - RO
     - The link is down and the trackers are still draining
   * - 3
     - LL_RESET_BUSY
     - RO
     - A link layer reset is in progress
   * - 4
     - WIDTH_X8
     - RO
     - The link runs at x8
   * - 5
     - TRAIN_FAILED
     - RO
     - Training is in FAILED (four failed attempts in a row, or fewer than 8
       good lanes)
   * - 6
     - MDH_DISABLED
     - RO
     - MDH Disable in effect
   * - 11:8
     - TRAIN_STATE
     - RO
     - State of the training state machine
   * - 15:12
     - TIMEOUT_STATE
     - RO
     - The training state whose time limit expired last, or 0 if none has
       expired since reset

LANE_STATUS (0x044) shows the receive lock of each physical lane and
LANE_GOOD (0x048) the lanes that training found good, one bit per physical
lane in bits 17:0 (bits 17:16 are the spares and read 0 when they are left
out). In LANE_GOOD, bit n is receive lane n (element n of
``lane_rx_data_i``). Both are RO.

LANE_MAP0 to LANE_MAP2 (0x04C to 0x054) are RO. Logical lane n has a 5-bit
field at offset 0x04C + 4 × (n / 6), bits 5 × (n mod 6) + 4 to 5 × (n mod 6),
holding the physical lane that carries it. A logical lane that no physical
lane carries (after reset, and lanes 8 to 15 at x8) reads 31, so the registers
reset to 0x3FFFFFFF, 0x3FFFFFFF and 0x000FFFFF.

.. list-table:: ERR_STATUS (0x058)
   :header-rows: 1
   :widths: 12 28 10 50

   * - Bits
     - Field
     - Access
     - Meaning
   * - 0
     - UE_VALID
     - RW1CS
     - An uncorrectable error was logged. Clearing it also clears UE_CAUSE
       and ERR_INFO and re-arms the log.
   * - 1
     - UE_MULTIPLE
     - RW1CS
     - A further uncorrectable error occurred while UE_VALID was set
   * - 7:4
     - UE_CAUSE
     - RO, sticky
     - Cause of the first error: 1 early protocol flit, 2 second INIT.Param,
       3 unknown control type, 4 message without a credit, 5 malformed flit,
       6 Retry.Req outside the unacknowledged range, 7 reinitialization
       limit, 8 training failure, 9 far end reset, 10 acknowledgment beyond
       the unacknowledged flits, 11 Retry.Ack field out of range, 12 INIT.Param
       wrap value not allowed, 13 received message field not allowed, 14 link
       encryption error

ERR_INFO (0x05C) is RO and sticky. It holds the details that the unit
reporting the first error attached to it, and reads 0 once UE_VALID is
cleared.

.. list-table:: ERR_INFO by cause
   :header-rows: 1
   :widths: 30 70

   * - UE_CAUSE
     - ERR_INFO
   * - 1, 2, 3, 5, 12
     - Bits 31:0 of slot 0 of the flit
   * - 4, 9
     - 0
   * - 6
     - Bits 23:16 the Eseq of the Retry.Req, 15:8 the write pointer (sequence
       number of the next new flit), 7:0 the count of unacknowledged flits,
       all taken in the cycle the Retry.Req is checked. Bits 31:24 are 0.
   * - 7
     - Num_Phy_Reinit
   * - 8
     - Bits 13:10 the training state that failed, 9:5 the far end's count of
       good lanes, 4:0 this end's count of good lanes
   * - 10
     - Bit 16 set for a Full_Ack and clear for Ak, bits 15:8 the
       acknowledgment, 7:0 the unacknowledged flits that it could free, all
       taken in the cycle the flit arrived. Bits 31:17 are 0.
   * - 11
     - Bits 31:24 Num_Free_Buf, 23:16 Echo_Eseq and 15:8 Wr_Ptr of the
       Retry.Ack, 7:0 this end's Eseq when it arrived
   * - 13
     - Bits 31:0 of the refused message (``msg_t``) as received, the first in
       message order when a flit holds several
   * - 14
     - Bits 3:0 the link encryption cause, and bits 31:4 as the table of
       link encryption errors in :ref:`ide` gives for that cause

.. list-table:: CORR_STATUS (0x060), all RW1C
   :header-rows: 1
   :widths: 12 28 60

   * - Bit
     - Field
     - Set when
   * - 0
     - CRC_ERROR
     - A flit failed its CRC, or the FEC could not correct it
   * - 1
     - RETRY_REQ_RCVD
     - A Retry.Req was received
   * - 2
     - RETRY_REQ_SENT
     - A Retry.Req was sent
   * - 3
     - RETRY_TIMEOUT
     - A Retry.Ack did not arrive in time
   * - 4
     - PHY_REINIT
     - Retry asked for PHY reinitialization
   * - 5
     - RETRAIN
     - The link retrained
   * - 6
     - REPAIR
     - A lane was replaced by a spare
   * - 7
     - DEGRADE
     - The link dropped to x8
   * - 8
     - TRAIN_RESTART
     - Training reached the time limit of a state and started again
   * - 9
     - FEC_CORRECTED
     - The FEC corrected a flit

.. list-table:: PROTO_STATUS (0x064), all RW1C
   :header-rows: 1
   :widths: 12 28 60

   * - Bit
     - Field
     - Set when
   * - 0
     - MEM_TAG_REUSE
     - A memory request arrived with a tag already in flight
   * - 1
     - MEM_TAG_RANGE
     - A memory request arrived with a tag at or above ``MEM_TRACKERS``
   * - 2
     - MEM_UNKNOWN_OPCODE
     - A memory request had an unknown opcode
   * - 3
     - CACHE_UNKNOWN_TAG
     - A GO or read data arrived for no request waiting for it, or the cache
       returned write-back data that matches no write pull
   * - 4
     - CACHE_CLASS_ABSENT
     - A cache message arrived in a build without the cache classes
   * - 5
     - CACHE_SECOND_REQ
     - The cache sent a request for a line with one pending

IRQ_ENABLE (0x068) is RW and IRQ_STATUS (0x06C) shows the sources, with the
same bit for each. ``irq_o`` is high while any status bit with its enable set
is high, one cycle after the status.

.. list-table:: IRQ_STATUS (0x06C)
   :header-rows: 1
   :widths: 12 28 10 50

   * - Bit
     - Field
     - Access
     - Meaning
   * - 0
     - UNCORR
     - RO
     - ERR_STATUS.UE_VALID
   * - 1
     - CORR
     - RO
     - Any bit of CORR_STATUS
   * - 2
     - PROTO
     - RO
     - Any bit of PROTO_STATUS
   * - 3
     - LINK_CHANGE
     - RW1C
     - LINK_STATUS.LINK_UP changed
   * - 4
     - FEC
     - RO
     - FEC_LOG.VALID
   * - 5
     - IDE
     - RO
     - IDE_LOG.UNVERIFIED, IDE_STATUS.WRITE_REFUSED or
       IDE_STATUS.START_REFUSED

The counters are RW, 32 bits, and stop at 0xFFFFFFFF. Writing one sets its
value, and an event in the same cycle counts on the written value.

.. list-table:: Counters
   :header-rows: 1
   :widths: 12 28 60

   * - Offset
     - Name
     - Counts
   * - 0x070
     - CNT_CRC
     - CRC errors
   * - 0x074
     - CNT_RETRY
     - Retry.Req sent
   * - 0x078
     - CNT_TIMEOUT
     - Retry timeouts
   * - 0x07C
     - CNT_PHY_REINIT
     - PHY reinitializations asked by retry
   * - 0x080
     - CNT_REPAIR
     - Lane repairs
   * - 0x084
     - CNT_DEGRADE
     - Drops to x8
   * - 0x090
     - CNT_TRAIN_RESTART
     - Training restarts after a time limit
   * - 0x098
     - CNT_FEC_CORR
     - Flits corrected by the FEC
   * - 0x09C
     - CNT_FEC_UNCORR
     - Flits that the FEC could not correct, or whose CRC failed after a
       correction. They also count in CNT_CRC. A flit whose syndromes are all
       zero and whose CRC fails counts only in CNT_CRC and CRC_ERROR.
   * - 0x110
     - CNT_IDE_TAGS
     - Tags that matched at the receiver

.. list-table:: BUILD_CONFIG (0x088), RO
   :header-rows: 1
   :widths: 12 28 18 42

   * - Bits
     - Field
     - Default build
     - Meaning
   * - 0
     - CACHE_EN
     - 1
     - The cache classes and port are present
   * - 7:4
     - SPARE_LANES
     - 2
     - Number of spare lanes
   * - 11:8
     - LOG2_LLRB_DEPTH
     - 8
     - log2 of the replay buffer entries
   * - 15:12
     - LOG2_MEM_TRACKERS
     - 8
     - log2 of the memory requests in flight
   * - 19:16
     - LOG2_CACHE_TRACKERS
     - 7
     - log2 of the cache tracker entries

The default build reads 0x00078821.

.. list-table:: TRAIN_CTRL (0x08C)
   :header-rows: 1
   :widths: 12 28 10 50

   * - Bits
     - Field
     - Access
     - Meaning
   * - 0
     - RETRAIN
     - SC
     - Writing 1 asks training for a retrain. The request is acted on in
       ACTIVE and FAILED, and dropped in every other state. The bit always
       reads 0.
   * - 25:8
     - LANE_DISABLE
     - RW
     - Physical lanes that training must not use, one bit per lane. Bits of
       absent spare lanes read 0.

.. list-table:: FLIT_MODE (0x094)
   :header-rows: 1
   :widths: 12 28 10 50

   * - Bits
     - Field
     - Access
     - Meaning
   * - 0
     - FLIT256_EN
     - RW
     - Enables 256-byte flits at the next link up with a fresh link layer
   * - 8
     - FLIT256_CAP
     - RO
     - This build can use 256-byte flits
   * - 9
     - FAR_CAP
     - RO
     - The capable bit of the far end's last HELLO or LOCK frame
   * - 10
     - FAR_EN
     - RO
     - The enabled bit of the far end's last HELLO or LOCK frame
   * - 16
     - FLIT256_ACTIVE
     - RO
     - The link session uses 256-byte flits

Training reads FLIT256_EN as it loads each HELLO or LOCK frame, so a write in
the first cycles after a reset takes effect in the first training. The field
must not change while training runs from HELLO to DESKEWED (see
:ref:`flit256`).

.. list-table:: FEC_LOG (0x0A0)
   :header-rows: 1
   :widths: 12 28 10 50

   * - Bits
     - Field
     - Access
     - Meaning
   * - 7:0
     - BYTE
     - RO
     - Flit byte corrected in the lowest codeword that needed a correction,
       0 for an uncorrectable flit
   * - 11:8
     - CW_ERR
     - RO
     - Codewords whose syndromes were not zero
   * - 30
     - UNCORR
     - RO
     - The logged flit was uncorrectable
   * - 31
     - VALID
     - RW1C
     - The log holds a flit. Writing 1 clears the whole log, and the next
       corrected or uncorrectable flit is logged. A flit whose syndromes are
       all zero and whose CRC fails is not logged, and counts only in CNT_CRC
       and CRC_ERROR.

.. _ide-registers:

Link encryption registers
~~~~~~~~~~~~~~~~~~~~~~~~~

These registers control link encryption and integrity (:ref:`ide`). Every
field not listed reads as zero, and IDE_EPOCH resets to 0x00400020. Every
other register in this group resets to 0.

.. list-table:: IDE_CTRL (0x100)
   :header-rows: 1
   :widths: 10 18 10 10 52

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0
     - TX_START
     - SC
     - 0
     - Writing 1 asks the transmitter to start or switch with TX_SLOT.
   * - 1
     - TX_SLOT
     - RW
     - 0
     - Transmit slot of the next start.
   * - 2
     - REQUIRED
     - RWS
     - 0
     - No protocol flit goes or is accepted in clear.

A write of 1 to TX_START reaches the transmitter as a one-cycle request in the
cycle after the access phase, with the TX_SLOT of the same write.

.. list-table:: IDE_EPOCH (0x104)
   :header-rows: 1
   :widths: 10 18 10 10 52

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 7:0
     - EPOCH_LEN
     - RWS
     - 0x20
     - Flits of an epoch before it closes, 8 to 255. A value below 8 acts as
       8.
   * - 25:16
     - IDLE_CLOSE
     - RWS
     - 0x40
     - Cycles of the idle-close timer, 1 to 1023. A value of 0 acts as 1.

.. list-table:: IDE_STATUS (0x108)
   :header-rows: 1
   :widths: 10 20 10 60

   * - Bits
     - Field
     - Access
     - Meaning
   * - 0
     - TX_ACTIVE
     - RO
     - The transmitter has sent IDE.Start in this session.
   * - 1
     - TX_KEY_SLOT
     - RO
     - Transmit slot in use.
   * - 2
     - TX_STARTING
     - RO
     - A start is in progress, from the request to the last IDE.Idle.
   * - 4
     - RX_ACTIVE
     - RO
     - The receiver has accepted IDE.Start in this session.
   * - 5
     - RX_KEY_SLOT
     - RO
     - Receive slot in use.
   * - 9:8
     - TX_FRESH
     - RO
     - Transmit slot ``s`` is fresh (bit ``8 + s``).
   * - 11:10
     - RX_FRESH
     - RO
     - Receive slot ``s`` is fresh (bit ``10 + s``).
   * - 16
     - WRITE_REFUSED
     - RW1C
     - A key write was refused.
   * - 17
     - START_REFUSED
     - RW1C
     - A start request was refused.

.. list-table:: IDE_LOG (0x10C)
   :header-rows: 1
   :widths: 10 20 10 60

   * - Bits
     - Field
     - Access
     - Meaning
   * - 0
     - UNVERIFIED
     - RW1CS
     - The link layer was cleared while an epoch was unverified.

CNT_IDE_TAGS (0x110) is a counter like those above: RW, 32 bits, stopping at
0xFFFFFFFF.

The key slots TX_KEY0 to RX_KEY1 are WO. Key word ``w`` of a slot (offset
``base + 4w``) holds key bytes ``4w`` to ``4w+3``, byte ``4w+k`` in bits
``8k+7:8k``, where key byte 0 is the first byte of the FIPS-197 key. A write
reaches the key unit one cycle after its access phase, with all 32 bits and a
mark of whether all four byte strobes were set. The key unit refuses a write
with fewer than four strobes, and a write into a slot in use, and sets
IDE_STATUS.WRITE_REFUSED (:ref:`ide`).

The register testbench ``tb_csr`` checks these registers in the tests ``csr``
and ``csr_nocache``, and alone in ``csr_ide`` (``+ide_only``). It reads the
reset value of every field after each reset. It checks that TX_START reads 0
and reaches the transmitter as a one-cycle request with the TX_SLOT of the
same write, writes IDE_EPOCH under byte strobes and shows every IDE_STATUS
field from the units. It sets and clears WRITE_REFUSED, START_REFUSED and
UNVERIFIED with their interrupt, lets a refused write win over its clear in
the same cycle, and counts and saturates CNT_IDE_TAGS. Every key word is
written with all four strobes and with fewer, and each is passed on once with
its bank, slot, word and data while the word reads 0. Offsets beside the key
slots and an unaligned key offset are refused. The warm reset keeps REQUIRED,
EPOCH_LEN, IDLE_CLOSE and UNVERIFIED and clears the rest, UNVERIFIED is not
set by an event while the registers are in reset, and a key write and a start
in the first cycle after the warm reset are passed on. The power-on reset
clears every field.

The test ``csr_por_late_stage`` (``+por_late_stage``) releases ``por_rst_ni``
with ``rst_ni`` high and writes ACK_TIMER with its setup phase in the first,
second and third cycle after the release, each after a release of its own.
With both first stages of the reset control resolving in the same cycle, the
write whose setup phase lies in the last cycle of the reset (the second cycle)
and the one after it must be kept. With ``por_meta_q`` forced low for one more
edge, as when the release lands close to a clock edge, each write must be
refused with PSLVERR or kept. In every cycle up to the end of each access,
neither the functional reset, the sticky writes nor the ports may be released
before the power-on reset.
