.. _flits-and-messages:

Flits and messages
==================

Every flit on the link is 528 bits: four 128-bit slots and a 16-bit CRC. Slot
``i`` is ``flit[128*i+127:128*i]`` and the CRC is ``flit[527:512]``. The lower
512 bits are called the payload. Both directions use the same format, and the
role of a link end only decides which message set it sends and which it
receives.

A flit is one of three kinds:

* A protocol flit carries a flit header and up to seven messages, or data
  chunks in place of messages where data is owed.
* An all-data flit carries four 16-byte data chunks and nothing else. It has
  no flit header, so it carries no acknowledgment and no credits.
* A control flit carries one control message in slot 0, and slots 1 to 3 are
  zero.

The receiver knows an all-data flit from the number of chunks still owed when
the flit starts, never from its contents. Four or more chunks owed makes the
next flit an all-data flit, and fewer makes it a protocol or control flit,
which bit 0 of slot 0 tells apart. Control flits (LLCRD and INIT.Param) are
sent only where no chunks are owed, while a Retry flit can appear anywhere,
because its CRC marks it.

Protocol flits
--------------

Slot 0 of a protocol flit is the header slot. Its low 64 bits are the flit
header and its high 64 bits hold one message or zero. Slots 1 to 3 are generic
slots, and each one's format is given by a 3-bit code in the flit header.

.. list-table:: Flit header, slot 0 bits 63 to 0
   :header-rows: 1
   :widths: 14 14 72

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``ftype``
     - 0 for a protocol flit, 1 for a control flit.
   * - 1
     - ``ak``
     - Acknowledges eight retryable flits.
   * - 2
     - ``be``
     - Every data header in this flit is followed by a byte-enable chunk.
   * - 3
     - ``sz``
     - Every data header in this flit carries 64 bytes (4 chunks) when 1, or
       32 bytes (2 chunks) when 0.
   * - 15:4
     - ``fmt[3:0]``
     - Slot format code of slot ``i`` at bits ``4+3i+2:4+3i``.
   * - 35:16
     - ``crd[4:0]``
     - Credits returned for class index ``c`` at bits ``16+4c+3:16+4c``.
   * - 36
     - ``es``
     - Epoch-start bit of link encryption (:ref:`ide`). While the receiver
       has no key in use it is a reserved bit, and a flit with it set is
       malformed.
   * - 63:37
     - reserved
     - Zero, checked by the receiver.

The packer fills ``ftype``, ``be``, ``sz`` and ``fmt``. The link layer merges
``ak`` and ``crd`` into the header as the flit is sent.

.. list-table:: Slot formats
   :header-rows: 1
   :widths: 14 8 78

   * - Format
     - Code
     - Slot contents
   * - ``SF_EMPTY``
     - 0
     - All zero. Slot 0 uses it when it holds no message.
   * - ``SF_MSG``
     - 1
     - Messages. Slot 0 holds one, in bits 127:64. A generic slot holds two,
       the first in bits 63:0 and the second in bits 127:64. A half whose class
       is ``MC_NONE`` is all zero, and at least one half holds a message.
   * - ``SF_DATA``
     - 2
     - One 16-byte data chunk, generic slots only.
   * - ``SF_BE``
     - 3
     - The byte-enable chunk, generic slots only. Bit ``b`` of bits 63:0
       enables byte ``b`` of the 64-byte line, and bits 127:64 are zero.

Codes 4 to 7 are malformed. The messages of a flit are ordered slot 0, slot 1
low, slot 1 high, slot 2 low, slot 2 high, slot 3 low and slot 3 high, and the
receiver delivers them in that order within each class. A flit carries at most
four messages of one class.

.. _messages:

Messages
--------

A message is 64 bits (``msg_t``). Fields that a message does not use are
zero.

.. list-table:: Message fields
   :header-rows: 1
   :widths: 12 14 74

   * - Bits
     - Field
     - Meaning
   * - 2:0
     - ``cls``
     - Class: 0 none, 1 Cache Req, 2 Cache Rsp, 3 Cache Data, 4 Mem Req_Rsp,
       5 Mem Data. The class index used for per-class arrays is ``cls - 1``.
   * - 6:3
     - ``opcode``
     - Opcode within the class and direction.
   * - 14:7
     - ``tag``
     - Request or snoop tag.
   * - 22:15
     - ``id``
     - Host completion id.
   * - 23
     - ``poison``
     - The data is poisoned.
   * - 24
     - ``flag``
     - Half of the line for 32-byte data (0 for bytes 0 to 31), bogus for
       write-back data, error for a completion.
   * - 63:25
     - ``addr``
     - Line address, physical address bits 44:6.

.. list-table:: Host to device messages
   :header-rows: 1
   :widths: 14 28 38 20

   * - Class
     - Opcodes
     - Fields
     - Zero
   * - Cache Req
     - 0 ``SNP_DATA``, 1 ``SNP_INV``
     - ``tag`` is the host snoop tag, ``addr``.
     - ``id``, ``poison``, ``flag``
   * - Cache Rsp
     - 0 ``GO_S``, 1 ``GO_E``, 2 ``GO_I``, 3 ``GO_WRITEPULL``, 4 ``GO_ERR``
     - ``tag`` is the device tracker index, ``id``.
     - ``poison``, ``flag``, ``addr``
   * - Cache Data
     - 0 ``DATA``
     - ``tag`` is the device tracker index, ``poison``. 64 bytes, so the
       flit's ``sz`` is 1.
     - ``id``, ``flag``, ``addr``
   * - Mem Req_Rsp
     - 0 ``MEM_RD``, 1 ``MEM_INV``
     - ``tag``, ``addr``.
     - ``id``, ``poison``, ``flag``
   * - Mem Data
     - 0 ``MEM_WR``, 1 ``MEM_WR_PTL``
     - ``tag``, ``addr``, ``poison``, ``flag`` as the half when 32 bytes.
       ``MEM_WR_PTL`` carries a byte-enable chunk and ``MEM_WR`` none.
     - ``id``, and ``flag`` in a flit whose ``sz`` is 1

The device checks the Zero column, the size of Cache Data, the opcodes of
the first three classes and the pairing of each Mem Data opcode with the
flit's ``be`` as each flit arrives, as :ref:`values-from-far-end` gives.

.. list-table:: Device to host messages
   :header-rows: 1
   :widths: 16 34 50

   * - Class
     - Opcodes
     - Fields
   * - Cache Req
     - 0 ``RD_SHARED``, 1 ``RD_OWN``, 2 ``CLEAN_EVICT``, 3 ``DIRTY_EVICT``
     - ``tag`` is the tracker index, ``addr``.
   * - Cache Rsp
     - 0 ``RSP_I``, 1 ``RSP_S``, 2 ``RSP_I_FWD_M``, 3 ``RSP_S_FWD_M``,
       4 ``COMP_ACK``
     - ``tag`` is the snoop tag for a snoop response, ``id`` for
       ``COMP_ACK``.
   * - Cache Data
     - 0 ``SNP_DATA``, 1 ``WB_DATA``
     - ``tag`` is the snoop tag (``SNP_DATA``) or the tracker index
       (``WB_DATA``, with ``id`` and ``flag`` as bogus), ``poison``.
   * - Mem Req_Rsp
     - 0 ``CMP``, 1 ``CMP_INV``
     - ``tag``, ``flag`` as error.
   * - Mem Data
     - 0 ``RD_DATA``
     - ``tag``, ``poison``. 64 bytes.

Data and the owed count
-----------------------

Messages of the Cache Data and Mem Data classes are data headers. A data header
announces ``n`` chunks: 4 when the flit's ``sz`` is 1 and 2 when it is 0, plus
one byte-enable chunk when the flit's ``be`` is 1. The byte-enable chunk is
always the last chunk of its message. Because ``sz`` and ``be`` sit in the flit
header, every data header of one flit has the same size and the same
byte-enable setting.

The chunks follow their headers in the order of the headers, in the next
generic slots of the same flit and then in the following flits, before any
later header's chunks. Data chunk ``k`` of a 64-byte message is bytes ``16k`` to
``16k+15`` of the line. A 32-byte message carries the half of the line that its
``flag`` gives, so its chunk ``k`` is bytes ``32*flag+16k`` to
``32*flag+16k+15``.

Both ends count the chunks owed. Scan a flit slot by slot, starting from the
count owed at the start of the flit:

#. A message in slot 0 that is a data header adds ``n``.
#. A generic slot seen while chunks are owed must be ``SF_DATA``, or
   ``SF_BE`` where the oldest owed message needs its byte-enable chunk, and it
   takes one chunk off the count.
#. A generic slot seen while nothing is owed must not be ``SF_DATA`` or
   ``SF_BE``. If it is ``SF_MSG``, each data header in it adds ``n`` once the
   slot has been read.
#. A flit that starts with four or more chunks owed is an all-data flit and
   takes four off the count.

A flit that breaks a rule is malformed. A protocol flit that starts with 1 to
3 chunks owed therefore begins its generic slots with exactly those chunks.
The largest count that can be owed at the end of a protocol flit is 10, which
is two 64-byte data headers with byte enables in slot 3.

Example of one flit that starts with one chunk owed from an earlier 64-byte
line and carries a 32-byte write without byte enables, so ``sz`` and ``be`` are
0:

.. list-table::
   :header-rows: 1
   :widths: 14 18 18 50

   * - Slot
     - Format
     - Owed after
     - Contents
   * - 0
     - ``SF_MSG``
     - 3
     - Flit header and ``MEM_WR`` (2 chunks).
   * - 1
     - ``SF_DATA``
     - 2
     - Last chunk of the earlier line, which completes here.
   * - 2
     - ``SF_DATA``
     - 1
     - Chunk 0 of the write.
   * - 3
     - ``SF_DATA``
     - 0
     - Chunk 1 of the write, which completes here.

This flit completes two data messages of one class, and the receive queue
takes both in the same cycle.

.. _control-flits:

Control flits
-------------

Slot 0 of a control flit holds the control header and payload, and slots 1 to
3 are zero. The receiver checks every fixed field.

.. list-table:: Control slot
   :header-rows: 1
   :widths: 14 86

   * - Bits
     - Field
   * - 0
     - ``ftype`` = 1.
   * - 1
     - ``ak`` for LLCRD, otherwise 0.
   * - 3:2
     - Zero.
   * - 7:4
     - Control type: 0 LLCRD, 1 Retry, 2 INIT, 3 IDE. Others are an unknown
       control type.
   * - 11:8
     - Subtype. Retry: 0 Idle, 1 Req, 2 Ack, 3 Frame. INIT: 1 Param. LLCRD:
       0 Acknowledge. IDE: 0 Start, 1 Idle, 2 MAC.
   * - 15:12
     - Zero.
   * - 111:16
     - Payload. Bits that the type does not use are zero.
   * - 127:112
     - Marker ``16'hC35A``.

.. list-table:: Control payloads
   :header-rows: 1
   :widths: 20 80

   * - Type
     - Payload bits
   * - LLCRD
     - 23:16 Acknowledge, whose bit 3 is zero, so Full_Ack is
       {Acknowledge[7:4], ``ak``, Acknowledge[2:0]}. 73:24 credits, 10 bits
       per class, class index ``c`` at ``24+10c+9:24+10c``.
   * - INIT.Param
     - 19:16 link version (1), 27:20 the sender's replay wrap value.
   * - Retry.Req
     - 23:16 Eseq, 28:24 Num_Retry, 33:29 Num_Phy_Reinit.
   * - Retry.Ack
     - 23:16 Wr_Ptr, 31:24 Echo_Eseq, 39:32 Num_Free_Buf, 44:40 Num_Retry.
   * - Retry.Idle, Retry.Frame
     - None.
   * - IDE.Start
     - 16 the receive key slot. Bits 111:17 zero.
   * - IDE.Idle
     - None.
   * - IDE.MAC
     - 111:16 the tag, tag byte ``t`` in bits ``8t+23:8t+16``.

The CRC is 16 bits with polynomial ``0x8BB7``, initial value ``0xFFFF``, no
reflection and no final XOR, computed over the payload from bit 511 down to
bit 0. A Retry flit carries the CRC XORed with ``16'h5AC3``, and every other
flit carries the plain CRC.

Packing
-------

``jy_pack`` holds one transmit queue of four messages per class. A header-only
class stores the message, and a data class also stores the line, its byte
enables, the ``full`` bit (``sz``) and the ``be_en`` bit (``be``). A message
accepted in cycle 0 can go into a flit built in cycle 1, and the flit leaves
the packer in cycle 2 for the link layer's CRC and source mux. The packer
builds a flit whenever the link layer's ``go_i`` is high and the flit has
something to carry, so a message that finds the packer idle is in the flit
built in the next cycle.

.. list-table:: Packer ports
   :header-rows: 1
   :widths: 24 8 68

   * - Port
     - Dir
     - Meaning
   * - ``tx_valid_i``, ``tx_ready_o``, ``tx_msg_i``
     - in/out
     - One valid/ready channel per class. ``tx_ready_o`` is low for a class
       whose queue is full, during ``ll_clear_i`` and for the cache classes
       when ``CacheEn`` is 0.
   * - ``credit_ge_i[c][k]``
     - in
     - The transmit credit count of class ``c`` is at least ``k+1``,
       registered.
   * - ``credit_take_o[c]``
     - out
     - Messages of class ``c`` placed in the flit built in this cycle, 0 to 4.
   * - ``llr_free_i``
     - in
     - Free replay buffer entries, not counting a flit written in this cycle.
   * - ``go_i``
     - in
     - The link layer takes a flit built in this cycle in the next one.
   * - ``mdh_disable_i``
     - in
     - At most one data header per flit.
   * - ``flit_valid_o``, ``flit_payload_o``, ``flit_all_data_o``
     - out
     - The flit built in the previous cycle.
   * - ``owed_zero_o``
     - out
     - No chunks owed after the flits built so far.
   * - ``ll_clear_i``
     - in
     - Returns the packer to its reset state.

The packer is split into units that synthesis flattens again. ``jy_pack_queue``
holds the class queues, the ages of their heads and the ready flags.
``jy_pack_hold`` turns ``llr_free_i`` into the thresholds below, and every
rule that holds messages out of a flit belongs there, beside the replay
reserve. ``jy_pack_assign`` assigns the slots of a 528-bit flit and
``jy_pack_beat`` those of a beat, ``jy_pack_owed`` follows the chunks owed,
and ``jy_pack_build`` builds the payload from the registered assignment.
``jy_pack`` itself takes the credits, counts the starvation passes and holds
the owed stream and the registered assignment.

Eligible classes
~~~~~~~~~~~~~~~~

A class is eligible for a flit when its queue holds a message whose header has
not been sent, it has at least one credit, and the replay buffer has room. A
flit that only finishes owed chunks, and an all-data flit, need 3 free entries:
the entry that is always empty, the flit being written in this cycle and the
flit itself. A flit with new messages also needs the two entries kept for
LLCRD and one for every further flit its owed chunks will take. The packer
applies this as two thresholds.

.. list-table:: Replay buffer thresholds
   :header-rows: 1
   :widths: 50 16 34

   * - Flit
     - ``llr_free_i``
     - Reason
   * - All-data, or only finishing owed chunks
     - 3 or more
     - 1 empty + 1 being written + 1 itself
   * - New messages, no data header
     - 5 or more
     - adds 2 for LLCRD
   * - New messages with a data header
     - 8 or more
     - adds ``ceil(10 / 4)`` for the most chunks a flit can leave owed

A data class is eligible only at the data threshold, and the other classes at
the message threshold. The packer compares the thresholds with the count of
the previous cycle less one, which is never more than the current count
because at most one flit is written per cycle. A class therefore becomes
eligible one cycle after the space appears, and nothing can be built in the
first cycle after reset. A test of any flit against the exact rule of
``5 + ceil(owed_after / 4)`` free entries, with ``owed_after`` the count owed
after it, always passes.

Slot assignment
~~~~~~~~~~~~~~~

A flit that starts with four or more chunks owed is an all-data flit and takes
the next four owed chunks. Otherwise the packer builds a protocol flit:

#. The eligible classes are put in fill order. A starving class (below) comes
   before one that is not, and among classes of equal standing the class whose
   oldest unsent message was accepted first comes first. Messages accepted in
   the same cycle count as older in the lower class index.
#. Each class may place as many messages as it has unsent, as it has credits,
   and never more than four. The first data class in fill order sets the flit's
   ``sz`` and ``be`` from its oldest unsent message. Each data class then places
   only its unbroken run of oldest messages that match them, so a data class
   whose oldest message differs places nothing in this flit. With
   ``mdh_disable_i`` set, only the first data class places a message, and only
   one.
#. The resulting sequence of messages goes into the flit in message order:
   the first into slot 0, and the rest into the generic slots, two to a slot,
   except that every generic slot reached while chunks are owed carries the
   next owed chunk instead.
#. Messages that do not fit stay queued for the next flit.

The header slot therefore goes to the oldest eligible class, and a class that
is out of credits never holds back the others. Each message takes one credit
of its class when its flit is built, and a data message takes its credit with
its header.

Starvation bound
~~~~~~~~~~~~~~~~

A class is passed over by a protocol flit when it is eligible for that flit
and places nothing in it. Each class counts the protocol flits that pass it
over in a row. The count returns to zero when the class places a message and
holds when the class is not eligible, and all-data flits leave it alone. A
class passed over by 8 protocol flits is starving, and the next protocol flit
for which it is eligible gives it the header slot, unless another starving
class is older. Data classes with a different ``sz`` or ``be`` from the
flit's, and the second data class under ``mdh_disable_i``, reach the header
slot this way. With several classes starving at once, a class can be passed
over for at most 12 protocol flits in a row, because every protocol flit
serves the oldest starving class and at most four others can be ahead of it.

Unpacking
---------

``jy_unpack`` takes every flit that the link layer accepts, with its all-data
flag and the count owed at its start, and delivers each message once, in order
within its class. The flit has already passed the CRC and format checks. A
message leaves ``jy_unpack`` only when its flit has been accepted, and a data
message only when its last chunk has.

Chunks are gathered in two line-assembly registers, which is the most data
messages that can be waiting for chunks between two flits. When a data message
is complete, the unpacker forms its byte enables. With a byte-enable chunk,
they are the chunk's bits within the bytes the message carries. Without one,
every byte the message carries is enabled: all 64 for a 64-byte message, and
the 32 bytes of its half for a 32-byte message. A 32-byte message is placed in
its half of the line and the other half is zero. ``poison`` and the other
fields pass through in the message.

.. list-table:: Receive queues
   :header-rows: 1
   :widths: 22 12 14 52

   * - Class
     - Depth
     - Banks
     - Written per flit
   * - Cache Req
     - 32
     - 4
     - up to 4 messages
   * - Cache Rsp
     - 64
     - 4
     - up to 4 messages
   * - Cache Data
     - 64
     - 2
     - up to 2 messages (the end of one line and a whole message)
   * - Mem Req_Rsp
     - 128
     - 4
     - up to 4 messages
   * - Mem Data
     - 128
     - 2
     - up to 2 messages

The depths equal the default credits, so the far end can never overflow a
queue. Entries written together are consecutive and land in different banks.
A queue that is empty passes a message to its output register in the cycle
its flit arrives, so ``rx_valid_o`` rises in the next cycle, and a full
output stage still delivers one message per cycle from the RAM banks.
``free_o[c]`` pulses once for every message taken from class ``c``.
``overflow_o`` is raised one cycle after a flit brings more messages of a class
than its queue has room for, and those messages are dropped. With ``CacheEn`` at 0 the cache queues are absent and cache
messages are dropped. ``ll_clear_i`` empties every queue and both assembly
registers.

Read throughput
---------------

64-byte reads from accelerator memory travel as Mem Data messages with
``sz`` 1 and no byte enables, so each needs one message position and four
chunks. The packer settles into a cycle of five flits that carries four lines:

.. list-table::
   :header-rows: 1
   :widths: 10 16 22 18 34

   * - Flit
     - Owed at start
     - Slot 0
     - Owed at end
     - Slots 1 to 3
   * - 1
     - 0
     - line A
     - 1
     - A0, A1, A2
   * - 2
     - 1
     - line B
     - 2
     - A3, B0, B1
   * - 3
     - 2
     - line C
     - 3
     - B2, B3, C0
   * - 4
     - 3
     - line D
     - 4
     - C1, C2, C3
   * - 5
     - 4
     - all-data
     - 0
     - D0 to D3 in slots 0 to 3

At x16 the gearbox passes 32 flits in 33 cycles, so the link carries

.. math::

   \frac{4}{5} \times \frac{32}{33} = 0.776 \text{ lines per cycle},

which at 400 MHz is 19.9 GB/s of read data. The target of 17.5 GB/s is
17.5 / (64 B × 0.4 GHz) = 0.684 lines per cycle, which leaves a margin of
13 %. The 128 Mem Data credits cover this rate over a credit loop of up to
114 cycles (1.12 lines per cycle).

Verification
------------

Two unit testbenches cover these rules, in addition to the top-level tests.
``tb_pack`` drives random traffic on all five classes with random credits,
replay buffer space, ``go_i`` and clears, and checks each flit against a
reference of these rules written in the testbench: the owed rules and chunk
contents, ``sz`` and ``be`` grouping, the per-class limit, credits, the
replay buffer thresholds, the header slot choice, that nothing eligible is
left behind while a message position is free, the starvation bound, that a
flit is built whenever there is something to carry, and delivery once and in
order. At the end it stops ``go_i`` and checks that the Mem Req_Rsp queue
takes exactly four messages. ``tb_pack_nocache`` runs it on the build
without the cache classes (``pack_nocache_s1``), where the starvation bound is
not reached because only the two memory classes are left. ``tb_unpack``
connects ``jy_pack`` to ``jy_unpack`` at the flit level and checks every
delivered message, its data and its byte enables, under receive backpressure
and clears.

.. list-table:: Unit test results
   :header-rows: 1
   :widths: 60 40

   * - Measurement
     - Result
   * - 64-byte reads at the x16 gearbox rate, packer output (``tb_pack``,
       seeds 1 to 5)
     - 0.775 lines per cycle
   * - 64-byte reads at the x16 gearbox rate, delivered by ``jy_unpack``
       (``tb_unpack``, seeds 1 to 3)
     - 0.776 lines per cycle
   * - Flits with four messages of one class (``tb_unpack``, seed 1)
     - 1,122
   * - Flits completing two data messages of one class (``tb_unpack``,
       seed 1)
     - 287
   * - All-data flits after four protocol flits in the read stream
       (``tb_unpack``, seed 1)
     - 772
   * - Longest run of protocol flits passing over an eligible class
       (``tb_pack``, seeds 1 to 5)
     - 9

Both testbenches also run under Verilator with assertions. Timing of the
packer's assignment cycle has not yet been measured in synthesis.
