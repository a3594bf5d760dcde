.. _link-layer:

Link layer
==========

The link layer sits between the packer and unpacker above it and the lane PHY
below it. It makes a lossy flit stream into a reliable one. Every flit carries
a CRC, every flit that holds messages or link state is kept in a replay buffer
until the far end acknowledges it, and a corrupted flit is recovered by the
Retry handshake of the CXL.cache/CXL.mem link layer notes. Three units share
the work:

* ``jy_llctl`` owns the link layer state, initialization, the CRC on both
  paths, the receive decode and its checks, acknowledgment counting, LLCRD and
  INIT.Param, and the final transmit source mux. Its receive decode is placed
  in ``jy_llctl_rx``, which checks the slots of a protocol flit in
  ``jy_llctl_rx_slots`` and decodes 256-byte flits in ``jy_llctl_rx256``.
  The control slot, slot format and message field checks that both flit
  modes apply are functions of the package ``jy_llctl_check_pkg``. Both CRC
  trees are ``jy_crc16``. The transmit side of both flit modes is placed in
  ``jy_llctl_build``. It holds the source mux, the control slots (LLCRD,
  INIT.Param and Retry.Idle), the payload and beat build with the trailer of
  256-byte flits, the transmit CRC and the flit register. The link layer state
  and the acknowledgment and flush counts stay in ``jy_llctl`` and reach the
  build as inputs.
* ``jy_llr`` owns the replay buffer, the sequence numbers of both directions
  and the two retry state machines. It keeps the buffer, the write pointer,
  the acknowledgment count, the check of a received Retry.Req and the
  sequencer of Retry flits. The local state machine (Retry.Req, the Retry.Ack
  check, timeout, Num_Retry, Num_Phy_Reinit and escalation) is placed in
  ``jy_llr_local``, and the remote one (Retry.Ack, the replay pointer and the
  replay read) in ``jy_llr_remote``.
* ``jy_credit`` owns the transmit credit counters and the receive credit
  returns.

The flit formats, the control slot fields and the CRC polynomial are defined
in :ref:`flits-and-messages`. This document gives the behaviour that uses them
in the 528-bit mode. With 256-byte flits the same rules are counted in flits of
four beats, and :ref:`flit256` gives what changes, including the transmit
pipeline and the replay rows.

Transmit path
-------------

One flit leaves the link layer in every cycle in which the PHY takes one. The
PHY tells the link layer two cycles ahead (``take_o[2]``), so ``jy_llctl``
lets the packer build in cycle 1 only when the flit will be taken in cycle 2,
and then loads its flit register for the PHY in cycle 2. In cycle 2 the source
mux picks the flit, the acknowledgment and credit fields are merged into a
protocol flit header, the CRC is computed and the flit is written to the
replay buffer beside the flit register. The sources are taken in this order:

#. A protocol or all-data flit that the packer built in the previous cycle.
   The packer is only allowed to build when nothing of higher priority is
   pending, so such a flit is never refused.
#. A Retry flit (Frame, Req or Ack) from ``jy_llr``.
#. A replayed flit from ``jy_llr``, sent with the CRC it was stored with.
#. INIT.Param.
#. IDE.MAC, then IDE.Start or IDE.Idle.
#. LLCRD.
#. Retry.Idle.

The packer is held off (``pack_go`` low) while a Retry flit or a replay is
pending, before the link is active, and while the PHY is down. A protocol flit
from the packer is still taken in the cycle after ``pack_go`` even if the PHY
went down in between. It is in the replay buffer, so the Retry.Req sent after
the retrain recovers it if the PHY dropped it.

Protocol, all-data, LLCRD and INIT.Param flits are retryable and are written to
the replay buffer in the cycle they are loaded. Retry flits are never stored.
While the PHY is down, or the link layer is down or in error, the link layer
offers no flit and the PHY sends its own filler.

The IDE control flits come from ``jy_ide_tx`` as requests (``mac_req_o``,
``start_flit_req_o``, ``idle_flit_req_o``). ``jy_llctl_build`` sends one only
in the ACTIVE state, when no chunks are owed and the replay buffer has the 4
free entries of an LLCRD with credits only. They are written to the replay
buffer like INIT.Param and carry the plain CRC. From the cycle after
IDE.Start until the last IDE.Idle has gone, an LLCRD is sent only with Full_Ack
above 0, because the far end counts IDE.Idle flits there and takes no other
flit but returns. It then goes only while the IDE.Idle lacks its room, by the
source order, so that acknowledgments flow when both ends start with nearly
full replay buffers (:ref:`ide`). While an IDE.Start or IDE.Idle is due the
packer is not started, so that the control flit gets the next slot.

While encryption is on, every flit that the packer built is protected. In the
build cycle the keystream at the head of ``jy_ide_tx`` is XORed into each slot
whose format is not ``SF_EMPTY`` (in slot 0 only bits 127:64) and into all
four slots of an all-data flit. The CRC is the CRC of the plaintext XOR the
CRC terms of the masked slots, which the keystream unit forms a cycle ahead,
so the CRC path gains a single XOR. An all-data flit also masks the header
half of slot 0, and its CRC term is formed in the build cycle from the
keystream register, beside the CRC tree. Header bit 36 (``es``) is set when
``epoch_start_o`` is high. The packer is started only while the keystream of
its flit is ready.

Every flit built from the packer, and every IDE control flit, is reported to
``jy_ide_tx`` in its build cycle (``sent_*``), together with the payload as
sent. A replayed flit is never reported, masked again or hashed, because it
comes from the replay buffer as stored.

Receive path
------------

The receiver computes the CRC of every flit and compares it with both the
plain and the marked form. In the cycle the flit arrives from the PHY it sorts
the flit into one of three outcomes:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Outcome
     - Condition
   * - Retryable flit
     - The plain CRC matches.
   * - Retry flit
     - The marked CRC matches and the slot is a Retry control slot whose fixed
       bits and unused payload bits are all correct.
   * - CRC error
     - Neither form matches, or the marked CRC matches a slot that fails the
       Retry checks.

A retryable flit is then accepted or discarded by ``jy_llr``. Only accepted
flits advance the expected sequence number, count toward acknowledgments,
update the chunks owed and reach the unpacker. The flit kind comes from the
count of chunks owed at the start of the flit, which is registered from the
previous accepted flit, so an all-data flit is known on arrival. The receiver
then checks every rule of :ref:`flits-and-messages` that a flit can break:

* fixed and reserved bits of control slots, and zero slots 1 to 3;
* the control type and subtype;
* the slot formats, the data-owed rules including the position of the
  byte-enable chunk, empty halves and empty slots being zero, and at most
  four headers of one class;
* LLCRD and INIT.Param only where no chunks are owed.

An accepted flit that fails a check is uncorrectable (``UE_MALFORMED``, or
``UE_UNKNOWN_CTL`` for a control type or subtype that does not exist). The
values that the flit carries are checked in the same cycle, and
:ref:`values-from-far-end` gives the legal range of each and the outcome of a
value outside it. A flit refused by any of these checks passes nothing on,
neither messages nor acknowledgments nor credits. The
unpacker receives the payload, the all-data flag and the chunks owed at the
start of the flit one cycle after the flit arrives. Acknowledgments and
credits taken from the flit reach ``jy_llr`` and ``jy_credit`` in the same
cycle. A cache-class message in a build without the cache classes raises
``class_absent_o`` for the error log, and the unpacker drops it.

Initialization
--------------

The link layer has four states. After reset it is down.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - State
     - Behaviour
   * - DOWN
     - The packer, unpacker, credits and replay buffer are held clear. The
       receiver runs but accepts only INIT.Param and drops other retryable
       flits unseen. Nothing is sent. The state ends when the PHY is up, the
       trackers have drained and LL_Reset is clear. After LL_Reset, DOWN ends
       only once the PHY has gone down and come up again, so the far end
       hears the fresh flag before any flit of the new session. A fresh far
       end seen in DOWN clears the receive side again, so the INIT.Param of
       its newer session replaces the one held.
   * - INIT
     - Retry.Idle is sent until one CRC-good flit has been received, then one
       INIT.Param with sequence number 0, unless LL_Init_Stall holds it.
       Retry flits are sent as needed. The state ends when INIT.Param has been
       both sent and received.
   * - ACTIVE
     - Normal operation. The receive credits are granted on entry, or when
       LL_Crd_Stall is cleared.
   * - ERROR
     - Entered on any uncorrectable event. Everything is held clear and nothing
       is sent until you write LL_Reset or reset the block.

The receiver already runs in DOWN because the far end may send its INIT.Param
as soon as it sees the PHY's filler flits, which can happen while this end is
still draining. The receive side is cleared on entry to DOWN.

INIT.Param carries the sender's wrap value W, which is ``LLRB_DEPTH - 1`` and
must be at least 22 (with 256-byte flits ``LLRB_DEPTH / 4 - 1``, at most 63,
and a received value must lie from 22 to 63). Until
an INIT.Param has been accepted, the receiver tracks sequence numbers with the
default wrap value 9. The received value takes effect one cycle after the
INIT.Param is accepted, well within the 8 flits that the CXL.cache/CXL.mem
link layer notes allow (section Link Layer Initialization). A retryable flit
other than INIT.Param accepted before INIT.Param is ``UE_EARLY_PROTO``, and a
second INIT.Param is ``UE_SECOND_INIT``. A corrupted INIT.Param is recovered by
replay like any other flit.

The INIT_State field of the control and status register reports the steps.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - INIT_State
     - Meaning
   * - 0 NOT_RDY_FOR_INIT
     - INIT.Param has not been sent, stalled or not.
   * - 1 PARAM_EX
     - INIT.Param has been sent and the far end's has not been received.
   * - 2 CRD_RETURN_STALL
     - Both were exchanged and LL_Crd_Stall holds the credit grant.
   * - 3 INIT_DONE
     - Both were exchanged and the credits are granted or about to be.

Sequence numbers
----------------

Sequence numbers are implicit. The transmitter numbers its retryable flits 0
to W and wraps to 0, and the receiver counts the flits it accepts the same way
with the far end's W. Every modulo step is a compare and a select. The
distance from ``b`` forward to ``a`` is ``a - b`` when ``a >= b`` and
``a - b + W + 1`` otherwise.

Acknowledgments and LLCRD
-------------------------

The receiver counts accepted retryable flits, and the transmitter returns the
count to the far end in two ways. A protocol flit that has a header sets Ak
when eight or more are pending, which returns eight. An LLCRD returns every
pending acknowledgment as Full_Ack, together with every pending credit. Note
that all-data flits have no header and return nothing.

.. list-table:: LLCRD triggers
   :header-rows: 1
   :widths: 30 70

   * - Trigger
     - Condition
   * - Ack Force Threshold
     - The pending count is at least the threshold (register 0x28, default
       0x10) and the packer has no flit in this slot.
   * - Flush timer
     - More than one acknowledgment or any credit has been pending, with no
       protocol flit header or LLCRD sent, for the flush time (register 0x28,
       default 0x20 cycles), and the packer has no flit in this slot.

An LLCRD is sent only in the ACTIVE state, where no chunks are owed, and only
when the replay buffer has room for it (see below). With 256-byte flits no
LLCRD is sent, because every retryable protocol flit returns all pending
acknowledgments and credits in its trailer. A received Ak frees eight
replay buffer entries and a received Full_Ack frees that many, oldest first.
The far end never has more than W flits outstanding, so Full_Ack fits its 8
bits.

An acknowledgment can never free more flits than are unacknowledged, and one
that would is ``UE_ACK_RANGE``. ``jy_llr`` exports the room for it
(``ack_room_o``), which is the unacknowledged count less the acknowledgment it
applies in the same cycle. The receive decode compares the Ak or Full_Ack of
the arriving flit with that room. Both operands of the subtraction are
registers and the acknowledgment comes straight from the flit, so the compare
runs beside the CRC tree and adds no cycle to the receive path. A new flit
written in the same cycle is left out of the room, because no acknowledgment
for it can have arrived yet.

Replay buffer and its reserve
-----------------------------

The replay buffer has ``LLRB_DEPTH`` entries of 528 bits in one single-port
RAM. With 256-byte flits an entry is a row that holds one beat, and a flit
takes four rows. A flit is written in the cycle it is sent. A replay reads the RAM only in
cycles in which no flit is written, which always holds because a replayed flit
takes the place of a new one in the source mux. The read is started during
the Retry.Frame flits, so the first replayed flit follows the Retry.Ack with no
gap.

At most W flits are unacknowledged, so one entry is always empty and a full
buffer never looks like an empty one. Two more entries are kept for LLCRDs that
carry acknowledgments, so acknowledgments keep flowing when both buffers are
nearly full, also inside the IDE.Idle gaps of a key start at both ends. The
free count seen by the packer counts every flit written before the current
cycle, and the packer adds one for a flit that may be written in the current
cycle.

.. list-table:: Free entries needed to send
   :header-rows: 1
   :widths: 40 60

   * - Flit
     - Free entries before it is written
   * - LLCRD with Full_Ack above 0
     - 2 (the empty entry and itself)
   * - LLCRD with credits only, INIT.Param
     - 4 (empty entry, reserve of 2, itself)
   * - Protocol flit with new headers
     - 4 plus one for every further flit its owed chunks will take, a final
       partial flit counting whole
   * - All-data flit, or protocol flit that only finishes owed chunks
     - None beyond the above, because the earlier header reserved them

IDE.MAC bound and encryption hold
---------------------------------

The packer applies the hold and the IDE.MAC bound of :ref:`ide` together with
the replay reserve. ``jy_pack_hold`` ANDs ``pack_hold_o`` and
``pack_msg_ok_o`` of ``jy_ide_tx`` into the header threshold and
``pack_data_ok_o`` into the data-header threshold, and the result is
registered into the ready flags of the class queues, as the reserve is. The
flags come from registers, so they add one gate ahead of the ready registers
and none to the slot assignment.

A flag that ``jy_ide_tx`` registers in cycle ``t`` reaches the slot assignment
in cycle ``t + 2``, and that flit is built in cycle ``t + 3``. By then up to
two protected flits that the flag did not count have been sent in the 528-bit
mode, and one in the 256-byte mode (the flit before, for a message placed in
beat 0 or 1). The flags must therefore leave that many flits of margin below
the thresholds of :ref:`ide`.

.. list-table:: Bound flags as formed from the count of flits sent
   :header-rows: 1
   :widths: 40 30 30

   * - Flag
     - 528-bit mode
     - 256-byte mode
   * - ``pack_msg_ok_o``
     - ``n ≤ 5``
     - ``n ≤ 6``
   * - ``pack_data_ok_o``
     - ``n ≤ 2``
     - ``n ≤ 5``

Here ``n`` counts every protected flit sent up to and including the cycle in
which the flag is registered. At full rate the packer builds a flit in every
cycle, so these thresholds give the bound of :ref:`ide` with no slack.

The hold reaches the slot assignment a cycle late in the same way, so a flit
that the packer began before the hold can still gain a message. While the
hold is up, ``jy_llctl_build`` reports no chunks owed (``owed_zero_i`` of
``jy_ide_tx``) only once the packer has seen the hold, no packer flit is in
its build cycle and no 256-byte flit in progress holds a message or chunk.
``jy_ide_tx`` closes the epoch for a start only after that, so no protected
flit follows the close. Without the hold the same output is the plain
chunks-owed flag that the idle-close timer counts on.

Retry handshake
---------------

Each end runs two state machines. The local one recovers flits that this end
failed to receive, and the remote one replays flits that the far end failed to
receive. Both send their requests as a sequence of F = 4 Retry.Frame flits
followed by one Retry.Req or Retry.Ack, and the two sequences never
interleave. A received Retry.Req or Retry.Ack is acted on only when the flit
received just before it was a CRC-good Retry.Frame. Any other flit in between,
a CRC error included, makes the receiver ignore it.

Local retry
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - State
     - Behaviour
   * - NORMAL
     - Retryable flits are accepted, except that after a Retry.Ack the first
       (Eseq - Echo_Eseq) mod (W + 1) of them are discarded. A CRC error moves
       to REQ.
   * - REQ
     - Every retryable flit is discarded. Frames and a Retry.Req with Eseq,
       Num_Retry and Num_Phy_Reinit are sent, then the state moves to WAIT.
   * - WAIT
     - Every retryable flit is discarded and CRC errors are ignored. A
       Retry.Ack returns to NORMAL and clears Num_Retry and Num_Phy_Reinit. If
       no Retry.Ack arrives within 512 cycles of sending the Retry.Req, the
       state returns to REQ and Num_Retry increments.

A Retry.Ack is acted on in every state, a late one in NORMAL included. It
always sets the discard count to (Eseq - Echo_Eseq) mod (W + 1), because the far
end replays from Echo_Eseq and this end has already accepted the flits up to
Eseq. A Retry.Ack whose fields fail the checks of the next paragraph is
``UE_RETRY_ACK`` instead. It changes no state and no received value, and the
link goes down.

The checks follow from the order of the channel. Retry.Acks arrive in the order
of the Retry.Reqs they answer, and a Retry.Req carries the Eseq of its time, so
a Retry.Ack can echo no Eseq older than the Echo_Eseq of the last Retry.Ack
acted on, and none newer than the Eseq of the last Retry.Req sent. ``jy_llr``
therefore keeps two counts of accepted flits:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Count
     - Flits accepted since
   * - Span
     - The Echo_Eseq of the last Retry.Ack acted on. It is 0 after the link
       layer is cleared and is set to the discard count by each Retry.Ack
       acted on.
   * - Request span
     - The last Retry.Req was sent. It is 0 when a Retry.Req is sent and 256
       after the link layer is cleared.

Both counts are 9 bits wide and stop at 256, which is more than any W, so the
compare with the discard count is exact at every count. The discard count of
a new Retry.Ack must lie from the request span to the span, both included.
A correct far end never replays more than W flits past the Eseq of a
Retry.Req, because none of them was acknowledged when it received the
Retry.Req. Once W + 1 flits have been accepted since the last Retry.Req, no
Retry.Ack is legal, and neither is one before the first Retry.Req of a
link-layer session. Every flit that this end accepted before the Retry.Ack
arrived was sent before it, and the far end still holds every flit from the
oldest one this end has not acknowledged up to Wr_Ptr. W - Num_Free_Buf, the
far end's unacknowledged count, is therefore at least (Wr_Ptr - Eseq) mod
(W + 1) plus the acknowledgments this end has gathered and not yet sent.
Before INIT.Param is received the far end's W is not known, so only Echo_Eseq
is checked then. When a timeout finds Num_Retry already at 8, no Retry.Req is sent.
Instead Num_Retry returns to 0, Num_Phy_Reinit increments and ``jy_llr`` asks
the PHY to retrain (``phy_reinit_req_o``, held until the PHY goes down). The
state stays in WAIT with the timer restarted, so a PHY that does not retrain
leads to another timeout. When a
timeout finds Num_Retry at 8 and Num_Phy_Reinit at 4, the event is
``UE_REINIT_LIMIT`` and the link goes down. The timer counts only while the PHY
is up. Because a Retry.Ack clears Num_Phy_Reinit, the limit counts
reinitializations that follow one another with no completed handshake in
between, and retrains spread over a long session never take the link down.

Flits in flight are lost in any retrain, whether ``jy_llr`` or a lane asked for
it. The local state machine therefore moves to REQ whenever the PHY goes down,
and sends a Retry.Req once the PHY is up again. The replay buffer and every
sequence number are kept across the retrain.

A clear of the link layer keeps that request when the clear comes in the cycle
of the fall or while the PHY is down, as after LL_Reset before this end sent
INIT.Param. The far end then keeps its session, and it must replay its
INIT.Param for this end, whose receive side was cleared. Only the clear that
follows a far end's fresh link layer drops the request, because the far end
has started a new session and has nothing to replay.

Remote retry
~~~~~~~~~~~~

An accepted Retry.Req is checked against the unacknowledged range. Its Eseq must
lie between the oldest unacknowledged flit and the write pointer, both ends
included, or the event is ``UE_REQ_RANGE``. The transmitter then sends Frames
and a Retry.Ack, and replays from Eseq up to the write pointer. A later
Retry.Req cancels a replay in progress and starts again.

.. list-table:: Retry.Ack fields
   :header-rows: 1
   :widths: 24 76

   * - Field
     - Value
   * - Wr_Ptr
     - Sequence number of the next new flit when the Retry.Ack is sent.
   * - Echo_Eseq
     - Eseq of the Retry.Req being answered, where the replay starts.
   * - Num_Free_Buf
     - W minus the unacknowledged count when the Retry.Ack is sent.
   * - Num_Retry
     - Num_Retry of the Retry.Req being answered.

No new flit is written from the first Retry.Frame to the end of the replay.
A protocol flit that the packer built before the Retry.Req arrived can still be
written in the cycle after it, and the replay includes it. Flits that
are acknowledged during the replay are still replayed, and the far end
discards them through its discard count. The last values received in a
Retry.Req and a Retry.Ack are shown in the capability register.

Constants
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Constant
     - Value
   * - Retry.Frame flits before Retry.Req and Retry.Ack (F)
     - 4
   * - Retry timeout
     - 512 cycles from sending Retry.Req
   * - Num_Retry at which the PHY is reinitialized
     - 8
   * - Num_Phy_Reinit at which the link goes down
     - 4
   * - Default wrap value before INIT.Param
     - 9

CRC example
-----------

Both paths compute the CRC defined in :ref:`control-flits` with one parallel XOR tree per CRC bit,
built from the serial definition at elaboration. For an all-zero payload the
RTL gives these values:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Flit
     - CRC field
   * - Retryable flit, payload all zero
     - ``16'hD482``
   * - Retry flit, payload all zero (not a legal Retry slot)
     - ``16'h8E41`` (``16'hD482 ^ 16'h5AC3``)

Credits
-------

``jy_credit`` keeps a 10-bit transmit counter per class, which saturates at
1023. A credit is taken in the cycle the packer assigns a message to a flit,
and the packer sees the result in the next cycle through flags that tell
whether at least 1, 2, 3 or 4 credits are left. Credits received from the far
end are added one cycle after the flit that carried them was accepted, so the
flags show them two cycles after that flit arrived.

The receive side keeps a return count per class. It starts at the Rx Credit
Control values when the credits are granted, at most once per link-layer
session, and grows by one for every receive queue entry freed. A protocol flit
header returns up to 15 per class and an LLCRD up to 1023 per class. The count
is reduced by exactly what was sent, in the cycle it was sent.

In a build without the cache classes, 0 credits are advertised for them, and
credits that the far end returns for them are dropped.

.. _values-from-far-end:

Values received from the far end
--------------------------------

A far end with a fault, or a corruption that the CRC misses, can send any
value in any field. The receive decode passes on only the values in the table,
and every other value has the outcome given. W is the far end's wrap value
(9 before its INIT.Param is accepted), Eseq this end's expected sequence
number, and "refused" means that the flit or Retry flit is uncorrectable, is
logged with its cause, passes nothing on and changes no counter.

.. list-table::
   :header-rows: 1
   :widths: 24 36 40

   * - Field
     - Legal values
     - Outcome of other values
   * - Flit header ``ftype``
     - 0 or 1
     - None other
   * - Flit header ``ak``
     - 1 only when the room for acknowledgments is at least 8
     - Refused, ``UE_ACK_RANGE``
   * - Flit header ``be``, ``sz``
     - Any, but ``sz`` 1 in a flit that holds a Cache Data message, ``be`` 0
       in a flit that holds a ``MEM_WR`` and ``be`` 1 in a flit that holds a
       ``MEM_WR_PTL``
     - A Cache Data message in a flit whose ``sz`` is 0, a ``MEM_WR`` in a
       flit whose ``be`` is 1 and a ``MEM_WR_PTL`` in a flit whose ``be`` is
       0 are refused, ``UE_MSG_FIELD``. Otherwise none other, and they apply
       only to data headers. The byte enables of a Cache Data message are
       ignored, and the cache receives the whole line as sent.
   * - Slot format codes
     - 0 to 3, as the owed rules of :ref:`flits-and-messages`
       allow
     - Refused, ``UE_MALFORMED``
   * - Flit header ``crd``
     - 0 to 15 per class
     - None other. Added to the transmit counter, which saturates at 1023.
       Dropped for a class that the build leaves out.
   * - Flit header reserved bits, empty slots and halves, byte-enable chunk
       upper half
     - Zero. The epoch-start bit may be 1 while a key is in use.
     - Refused, ``UE_MALFORMED``
   * - Message ``cls``
     - 1 to 5, or 0 in an empty half
     - 6 and 7 refused, ``UE_MALFORMED``. A cache class in a build without
       it is dropped and sets ``cache_class_absent``.
   * - Message ``opcode`` of Cache Req, Cache Rsp and Cache Data
     - 0 to 1, 0 to 4 and 0
     - Refused, ``UE_MSG_FIELD``
   * - Message ``opcode`` of Mem Req_Rsp and Mem Data
     - 0 to 1
     - Left to the memory tracker, which drops the message, returns its
       credit and sets ``mem_unknown_opcode`` (:ref:`errors-and-resets`)
   * - Message fields in the Zero column of the host to device messages
       (:ref:`messages`)
     - Zero
     - Refused, ``UE_MSG_FIELD``
   * - Message ``tag`` of Cache Req
     - Any
     - None other
   * - Message ``tag`` of Cache Rsp and Cache Data
     - Below ``CACHE_TRACKERS``, naming a request that waits for the message
     - Left to the cache tracker, which drops the message, returns its credit
       and sets ``cache_unknown_tag``. A GO opcode that does not fit the
       request is treated the same way.
   * - Message ``tag`` of Mem Req_Rsp and Mem Data
     - Below ``MEM_TRACKERS`` and not in flight
     - Left to the memory tracker, which drops the message, returns its
       credit and sets ``mem_tag_range`` or ``mem_tag_reuse``
   * - Message ``id``, ``poison``, ``flag``, ``addr`` that the class uses
     - Any
     - None other
   * - Control ``ftype``, fixed zero bits, marker, slots 1 to 3
     - As :ref:`control-flits` gives
     - Refused, ``UE_MALFORMED``. A Retry flit with a wrong one is a CRC error.
   * - Control type
     - LLCRD, INIT, Retry, IDE
     - Refused, ``UE_UNKNOWN_CTL``. The Retry type with the plain CRC is
       ``UE_MALFORMED``.
   * - Control subtype
     - LLCRD 0, INIT 1, Retry 0 to 3, IDE 0 to 2
     - Refused, ``UE_UNKNOWN_CTL``. A Retry flit with another subtype is a CRC
       error.
   * - LLCRD, INIT.Param or an IDE flit where chunks are owed
     - None
     - Refused, ``UE_MALFORMED``
   * - LLCRD Acknowledge bit 3
     - 0
     - Refused, ``UE_MALFORMED``
   * - LLCRD Full_Ack
     - 0 to the room for acknowledgments
     - Refused, ``UE_ACK_RANGE``
   * - LLCRD credits
     - 0 to 1023 per class
     - None other. Added with saturation at 1023, dropped for a class that the
       build leaves out.
   * - INIT.Param link version
     - Any
     - None other. Shown in LL_CAP and not checked.
   * - INIT.Param wrap value
     - 22 to 255
     - Refused, ``UE_WRAP_VALUE``. The value is neither used nor shown in
       LL_CAP.
   * - INIT.Param order
     - First retryable flit, once per session
     - ``UE_EARLY_PROTO``, ``UE_SECOND_INIT``. After the first INIT.Param, an
       INIT flit of any subtype is ``UE_SECOND_INIT``.
   * - Retry.Req Eseq
     - From the oldest unacknowledged flit to the write pointer
     - ``UE_REQ_RANGE``
   * - Retry.Req Num_Retry, Num_Phy_Reinit
     - Any
     - None other. Shown in LL_CAP.
   * - Retry.Ack Echo_Eseq
     - At most W, with (Eseq - Echo_Eseq) mod (W + 1) from the request span
       to the span
     - Refused, ``UE_RETRY_ACK``
   * - Retry.Ack Wr_Ptr
     - At most W, once INIT.Param is received
     - Refused, ``UE_RETRY_ACK``
   * - Retry.Ack Num_Free_Buf
     - Num_Free_Buf + (Wr_Ptr - Eseq) mod (W + 1) + acknowledgments owed at
       most W, once INIT.Param is received
     - Refused, ``UE_RETRY_ACK``
   * - Retry.Ack Num_Retry
     - Any
     - None other. Not used.
   * - Retry.Req or Retry.Ack not after a good Retry.Frame
     - None
     - Ignored

The message checks cover only what a message shows by itself. A value that
is legal in form but wrong for the state of a tracker, or for the number of
trackers in the build, is left to the tracker that holds that state. The
tracker drops the message, returns its credit and sets its bit in
PROTO_STATUS, and the link stays up. An unassigned memory opcode is left to
the memory tracker for the same reason, because ``mem_unknown_opcode`` names
that fault and a memory request with no meaning leaves no transaction
waiting. The three cache opcodes and the size of Cache Data are checked here
instead, and so is the pairing of a Mem Data opcode with the flit's ``be``,
because a write whose byte enables disagree with its opcode would reach
memory with the wrong bytes. A dropped snoop would leave the host waiting for its response, the
cache tracker would take any Cache Data opcode as ``DATA`` and any Cache Data
message as a whole line, and it would log an unassigned GO opcode as an
unknown tag.

A flit with several refused values is logged once, with the first cause in
this order: ``UE_EARLY_PROTO``, ``UE_SECOND_INIT``, ``UE_UNKNOWN_CTL``,
``UE_MALFORMED``, ``UE_WRAP_VALUE``, ``UE_MSG_FIELD``, ``UE_ACK_RANGE``.
For ``UE_MSG_FIELD``, ERR_INFO holds bits 31:0 of the refused message as
received, the first in message order when several are refused. The flit is
refused whole, so none of its messages reaches a receive queue, a tracker,
AXI4 or the cache ports, and the link goes down.

The checks of link encryption come after those of the table. A flit that the
receive encryption unit finds malformed is logged as ``UE_MALFORMED``, in the
place of that cause, and any other link encryption error as ``UE_IDE`` after
``UE_ACK_RANGE``, with the link encryption cause in ERR_INFO bits 3:0
(:ref:`ide`).

In a build without the cache classes, a cache-class message is only dropped
and sets ``cache_class_absent``, whatever its fields hold. A build for the
host role, which only the testbench uses as the far end, checks the opcodes
of all five classes against the device to host messages and no other message
field.

The least wrap value is the least Ack Force Threshold (0x10) plus 6, the
margin that the Ack Timer Control register of the CXL.cache/CXL.mem link layer
notes (section Link Layer Registers) asks between the threshold and the
received wrap value. A far end that returns more credits than it advertised
is not detected here. The transmit counter saturates, and the far end finds
the message sent without a credit (``UE_NO_CREDIT`` at its end).

Link down and restart
---------------------

The link goes down on any uncorrectable event from the link layer, the PHY or
the unpacker (a message without a credit is ``UE_NO_CREDIT``). The link layer
then enters ERROR, clears the packer, unpacker, credits and replay buffer, and
stays there until you write LL_Reset or reset the block. The list of causes is given in
:ref:`uncorrectable-events`.

LL_Reset and a far end that announces a fresh link layer both take the link
layer to DOWN, which clears it and restarts initialization by itself once the
trackers have drained. A fresh far end seen while this end was initializing or
active is logged as ``UE_FAR_RESET``. LL_RESET_BUSY in the link status register
rises when LL_Reset is seen and falls once the link layer has been cleared.
The link layer announces itself as fresh from a reset or restart until it has
sent its INIT.Param. An INIT.Param that leaves in the cycle of LL_Reset or of a
far restart still takes the flag to 0 for one cycle before DOWN raises it
again, so the far end hears a fall and a rise. An INIT.Param that the far end sent while this end was in
ERROR is replayed on the Retry.Req that follows the retrain.

Verification
------------

The unit testbench in ``dv/unit/llctl`` connects two ends, each made of
``jy_llctl``, ``jy_llr`` and ``jy_credit`` with a behavioural packer and
unpacker, through a channel of 44 cycles with the 32-of-33 gearbox take
pattern. The packer sends random mixes of header-only and data messages with
random ``sz`` and ``be``, gives each Mem Data message the write opcode that
its flit's ``be`` calls for, and keeps the replay reserve. The unpacker checks
every message and chunk, once and in order per class, and the chunks owed at
each flit. Every test also checks that both ends are active at the end and
that at most one flit per direction is left unacknowledged. Except where the
PHY goes down, every test checks that each end took as many Retry.Reqs as the
other end sent. In every cycle, every test checks that DRAIN_BUSY is set
exactly while the end is not active and not drained, and that the received
values of LL_CAP read zero in the cycle after each clear.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Case
   * - ``llctl_basic``
     - Traffic both ways without errors, with 256 and 32 entries.
   * - ``llctl_corrupt_proto``
     - One corrupted retryable flit. No timeout may occur.
   * - ``llctl_init_corrupt``
     - The first INIT.Param is corrupted and replayed.
   * - ``llctl_frame_wait``
     - A Retry.Frame before the Retry.Ack is corrupted while the requester
       waits. The error is ignored and no timeout may occur.
   * - ``llctl_frame_last``
     - The Retry.Frame just before the Retry.Ack is corrupted, so the Retry.Ack
       is ignored, the requester times out and retries.
   * - ``llctl_crc_on_ack``
     - The Retry.Ack is corrupted. Once the traffic has drained, the far end
       sends a Retry.Req outside the unacknowledged range, which must raise
       ``UE_REQ_RANGE`` with the ERR_INFO of the :ref:`block-registers` and take the link
       down.
   * - ``llctl_late_ack``
     - The Retry.Ack arrives after the timeout, and the second Retry.Ack reaches
       a receiver that is already normal.
   * - ``llctl_wrap_ack``
     - One-way traffic with 32 entries, so LLCRDs at the Ack Force Threshold
       acknowledge flits across the sequence wrap. The flit after a wrap and
       one LLCRD are corrupted.
   * - ``llctl_late_drain``
     - One end drains for 300 cycles after the PHY is up while the other has
       already sent INIT.Param.
   * - ``llctl_retrain``
     - The PHY goes down in the middle of a replay, losing the flits in flight.
   * - ``llctl_reinit``
     - Every flit one way is corrupted until the retry limit asks for PHY
       reinitialization.
   * - ``llctl_ll_reset``
     - LL_Reset in mid-traffic, with the far end told of the fresh link layer
       during the retrain.
   * - ``llctl_ll_reset_drain``
     - As ``llctl_ll_reset``, with the end's trackers draining for 600 cycles
       from the LL_Reset write, through the retrain and beyond it.
   * - ``llctl_ll_reset_cap``
     - One flit to the far end and the Retry.Ack that answers it are
       corrupted, so each end holds received Retry values, then LL_Reset as in
       ``llctl_ll_reset``. At the end, LL_CAP of each end must show the
       version and wrap value of the new session and only the Retry values
       taken in it.
   * - ``llctl_init_ll_reset``, ``llctl256_init_ll_reset``
     - LL_Reset in the cycle in which the end sends INIT.Param, at beat 3 of
       its flit in the 256-byte mode. The fresh flag must fall and rise, and
       the far end must clear its link layer and come back with it.
   * - ``llctl_early_ll_reset_same``, ``llctl_early_ll_reset_after``,
       ``llctl_early_ll_reset_twice`` and their ``llctl256_`` forms
     - LL_Reset after the far end's INIT.Param arrived and before this end
       sent its own, with the clear of the link layer in the cycle of the
       PHY fall, after it (in the 256-byte mode 5 cycles later, held by an
       open flit), or a second LL_Reset while the PHY is down. The end must
       send Retry.Req after the retrain, the far end must keep its session
       and replay its INIT.Param, and the link must come back.
   * - ``llctl_ack_range``
     - Once the traffic has drained, the far end sends an LLCRD with Full_Ack
       200. The end must raise ``UE_ACK_RANGE`` with the ERR_INFO of
       the :ref:`block-registers`, pass no acknowledgment, credit or payload on in that
       cycle, and go down.
   * - ``llctl_ak_range``
     - As ``llctl_ack_range``, with a protocol flit that carries only Ak.
   * - ``llctl_retry_ack_echo``
     - With 32 entries, the far end sends a Retry.Ack with Echo_Eseq 40, above
       W. The end must raise ``UE_RETRY_ACK`` and keep its discard count and
       the received values of LL_CAP.
   * - ``llctl_retry_ack_free``
     - As ``llctl_retry_ack_echo`` with 256 entries and Num_Free_Buf 255.
   * - ``llctl_wrap_range``
     - The far end's INIT.Param announces wrap value 21. The end must raise
       ``UE_WRAP_VALUE``, keep the default wrap value and stay inactive.
   * - ``llctl_drain_error``
     - Once the traffic has drained, the end's trackers start to drain and the
       far end sends a control flit of type 5. The end must raise
       ``UE_UNKNOWN_CTL`` with the slot's low word, keep DRAIN_BUSY set in
       ERROR for 200 cycles with the received values of LL_CAP cleared, and
       clear DRAIN_BUSY once drained.
   * - ``llctl_retry_plain_crc``
     - Once the traffic has drained, the far end sends a Retry.Idle slot with
       the plain CRC. The end must raise ``UE_MALFORMED`` with the slot's low
       word.
   * - ``llctl_retry_ack_stale``
     - With 32 entries, one flit to the end is corrupted, and once the traffic
       has drained the far end repeats the last Retry.Ack acted on. The
       request span is then above W, so the end must raise ``UE_RETRY_ACK``.

``tb_llctl_fields`` drives ``jy_llctl_rx`` alone with one protocol flit after
another and checks the outcome of each. Every opcode of every class, every
field in the Zero column with three values that are not zero (lowest bit,
highest bit, random) and both sizes of every class go at each message
position in turn. A refused flit must raise ``UE_MSG_FIELD`` with the low 32
bits of the message and pass on no payload, acknowledgment or credit, and
every other flit must pass on without an event. Each of these flits gets a
``be`` that its message allows, drawn at random where any will do. Then
``MEM_WR`` and ``MEM_WR_PTL`` go with both ``be`` values and both sizes at
each position, and each unassigned Mem Data opcode with both ``be`` values.
The chunks that a passed flit leaves owed, byte-enable chunks included,
follow in further flits. It also checks that a flit with several refused
messages logs the first in message order, also in random flits of write,
memory request and cache headers under one ``be`` and ``sz``, and that a
malformed flit keeps ``UE_MALFORMED``, also when a write disagrees with
``be``.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Build
   * - ``llctl_fields``
     - Device role with the cache classes, 307 flits refused and 289 passed
       in ``make test``
   * - ``llctl_fields_nocache``
     - Device role without the cache classes, where every cache-class message
       passes and sets ``cache_class_absent``
   * - ``llctl_fields_host``
     - Host role, which checks only the opcodes of the device to host
       messages

``tb_llctl_rx256`` checks the same decode with 256-byte flits, as
:ref:`flit256` describes.

``tb_llctl256`` connects two ends in the 256-byte mode beat by beat, through
channels of 44 cycles that take a beat every cycle (every other cycle with
``+x8=1``). Each direction has its own ``jy_fec_tx`` and ``jy_fec_rx``, and
every beat that ``jy_fec_tx`` seals is compared with the reference CRC-64 and
FEC functions. A corrupted flit has two bytes of one codeword changed, which
the FEC cannot correct. The channel carries whole flits, so a flit cut by a
retrain is lost before the receiver. Its packer fills beats under the replay
buffer thresholds of the mode, and its unpacker checks every beat that the
receive decode passes on. Every test checks the wrap value 63 at both ends
besides the checks of ``tb_llctl``.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Case
   * - ``llctl256_basic``, ``llctl256_basic_x8``
     - Traffic both ways without errors, at x16 and at x8.
   * - ``llctl256_crc``
     - One retryable flit in 60 corrupted at random, both ways.
   * - ``llctl256_lost_req``
     - One flit to end b and then end b's first Retry.Req are corrupted, so
       end b times out and asks again.
   * - ``llctl256_init_corrupt``
     - End a's INIT.Param is corrupted and replayed from sequence number 0.
   * - ``llctl256_ack_crc``
     - The Retry.Ack that answers a corrupted flit is corrupted.
   * - ``llctl256_wrap_ack``
     - One-way traffic, with end b acknowledging at the Ack Force Threshold
       alone, so its acknowledgments cross the wrap at 63. A flit just after
       the second wrap is corrupted.
   * - ``llctl256_omitted_class``
     - End b is built without the cache classes and drops the cache credits
       that end a returns.
   * - ``llctl256_stop_beat``, ``llctl256_stop_beat_x8``
     - The stream stops and retrains once after each beat position of a
       protocol flit that carries messages, and the flit is finished without
       takes.
   * - ``llctl256_stop_owed``
     - The stream stops after beats 0, 1 and 2 of a protocol flit with more
       chunks owed than the stopped beat holds, so that the beats finished
       without takes carry owed chunks. A stop is repeated until one of its
       finished beats did.
   * - ``llctl256_replay_retrain``
     - The stream stops after beat 1 of a replayed flit early in a replay. The
       Retry.Req after the retrain meets the rest of the replay and must wait
       for the end of a replayed flit.
   * - ``llctl256_late_req_replay``
     - One-way traffic from end a. One flit to end b is corrupted, and end b's
       first Retry.Req is held on the wire for 480 cycles, so that end b times
       out and asks again before the first Retry.Ack returns it to normal. The
       second Retry.Req reaches end a in the middle of a replayed flit that end
       b accepts, and must wait for the end of that flit.
   * - ``llctl256_fr4``
     - End a's direction is held until end a's replay buffer is full. End b
       then sends, so end a owes acknowledgments and credits. End a must
       return them from the reserve and then send Retry.Idle with them owed.

The link encryption tests run the same testbenches with a stand-in for the
transmit control of end a, and the packer testbench with the encryption
flags.

.. list-table:: Link encryption tests of the link layer
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - ``llctl_ide_tx``, ``llctl256_ide_tx``
     - The stand-in starts encryption, closes epochs by length, by the idle
       timer and for a key switch, and forms tags. The testbench checks every
       protected flit against the packer's plaintext under its own keystream
       and the formats in the clear header, the CRC of the flit as sent, the
       epoch-start bit, the IDE control slots, the gap of IDE.Idle flits
       after each IDE.Start and that no protected flit follows a close for a
       start. It decrypts each flit on the wire so that end b checks every
       message.
   * - ``llctl_ide_tx_corrupt``
     - As ``llctl_ide_tx`` with a corrupted flit now and then, so that
       protected flits are replayed as stored.
   * - ``llctl_ide_gap``, ``llctl256_ide_gap``
     - The flits of end a are held on the wire until its replay buffer has 8
       free entries. End b then starts to send and end a starts encryption,
       so its gap of IDE.Idle flits runs out of room while end a owes
       acknowledgments. An LLCRD with Full_Ack above 0, or a flit of returns
       alone with acknowledgments, must go inside the gap, and the gap must
       end with all its IDE.Idle flits. Without acknowledgments in the gap
       none goes there and the test fails.
   * - ``pack_ide_s1``, ``pack256_ide_s1``
     - The packer tests with the hold and both bound flags turning at random.
       The testbench places no message against the flags it saw a cycle
       before, as it does for the replay reserve.

In ``llctl_corrupt_proto`` the replayed copy reaches the receiver 103 cycles
after the corrupted flit, with 88 cycles of wire in the loop and no PHY
pipeline. The top-level tests measure the replay target with the PHY.

The units carry concurrent assertions for the contract with the packer and
the PHY, the replay buffer bound (never more than W unacknowledged, never a
write over an unacknowledged entry, never a write beside a replay read), the
LLCRD reserve, no LLCRD or INIT.Param while chunks are owed, and no transmit
credit take beyond the count. With 256-byte flits they also check that the
beat count follows the takes, that beats are built in order and a begun flit
ends within seven cycles, that a flit commits only at its last beat and never
as a Retry.Idle, that a flit of returns alone keeps the LLCRD reserve, and that
a replayed flit's rows follow one another. The assertions on acknowledgments
stay beside the checks on received values: an acknowledgment passed to ``jy_llr`` never
exceeds the room shown when its flit arrived, a wrap value taken is never
below 22, a Retry.Ack acted on has a discard count between the request span
and the span, the discard count never exceeds the span, a refused Retry.Ack
changes no count, and no flit that holds a refused message reaches the
unpacker.
