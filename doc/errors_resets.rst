.. _errors-and-resets:

Errors and resets
=================

The block sorts what goes wrong into three groups. Correctable events are
recovered by the link itself, by replay or by retraining, and are counted.
Uncorrectable events take the link down and log the first error's details.
Protocol errors at the trackers drop the offending message and keep the link
up. Each group sets status bits in the registers and has an interrupt enable
for ``irq_o``, as does a change of link state. The :ref:`register-map` gives the fields
and marks which of them are sticky.

Correctable events
------------------

The retry rules are given in :ref:`link-layer` and the training rules in
:ref:`lane-phy`, with their timeouts and limits.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Event
     - Cause and action
     - Logged in
   * - CRC error
     - A flit matches neither CRC form, or a Retry flit has a wrong fixed bit.
       The receiver starts a retry.
     - Correctable status, CRC error count
   * - Retry.Req sent
     - This end asks for a replay, after a CRC error or again after a retry
       timeout.
     - Correctable status, retry count
   * - Retry.Req received
     - The far end asks for a replay. This end replays from the requested
       sequence number.
     - Correctable status
   * - Retry timeout
     - No Retry.Ack arrived in time. Retry.Req is sent again with Num_Retry
       incremented.
     - Correctable status, retry timeout count
   * - PHY reinitialization
     - Num_Retry reached its limit. The lanes retrain with the link layer
       state kept, and Num_Phy_Reinit increments.
     - Correctable status, PHY reinitialization count
   * - Retrain
     - A lane in use lost lock, software asked for a retrain, or LL_Reset was
       written while the lanes were up. The lanes retrain, with the link layer
       state kept except after LL_Reset. LL_Reset while the lanes train
       restarts the training without this event.
     - Correctable status
   * - Repair
     - Training found a failed lane and mapped its logical lane onto a spare.
     - Correctable status, repair count
   * - Degrade
     - Fewer than 16 lanes are good, spares included, but at least 8 are,
       and the link runs at x8.
     - Correctable status, degrade count
   * - Training restart
     - A training state reached its time limit, or FAILED ended its wait.
       Training starts again from HELLO by itself, and the link status
       register shows the state whose limit expired.
     - Correctable status, training restart count

No correctable event loses or repeats a message, and none is visible at the
AXI4 or cache ports except as delay.

.. _uncorrectable-events:

Uncorrectable events
--------------------

An uncorrectable event takes the link down. The error status register records
the cause of the first one and the error information register its details.
Both are sticky and hold their value until software clears them. A later
event does not overwrite them and sets a flag for multiple errors instead.

.. list-table::
   :header-rows: 1
   :widths: 22 52 26

   * - Cause
     - Event
     - Restart
   * - ``UE_EARLY_PROTO``
     - A protocol or all-data flit arrived before INIT.Param.
     - LL_Reset or reset
   * - ``UE_SECOND_INIT``
     - After the first INIT.Param of a link-layer session, an INIT flit of
       any subtype arrived.
     - LL_Reset or reset
   * - ``UE_UNKNOWN_CTL``
     - A control flit has an unknown control type.
     - LL_Reset or reset
   * - ``UE_NO_CREDIT``
     - A message arrived for a full receive queue, so it was sent without a
       credit.
     - LL_Reset or reset
   * - ``UE_MALFORMED``
     - A flit breaks the slot format or data-owed rules of :ref:`flits-and-messages`.
     - LL_Reset or reset
   * - ``UE_REQ_RANGE``
     - A Retry.Req asks for a sequence number outside the unacknowledged
       range.
     - LL_Reset or reset
   * - ``UE_REINIT_LIMIT``
     - Num_Phy_Reinit reached its limit.
     - LL_Reset or reset
   * - ``UE_TRAIN_FAIL``
     - Training failed four attempts in a row or found fewer than 8 good
       lanes. The lanes train again by themselves after a wait.
     - LL_Reset or reset
   * - ``UE_FAR_RESET``
     - The far end announced a fresh link layer while this end's was active.
     - By itself, once drained
   * - ``UE_ACK_RANGE``
     - An Ak or a Full_Ack acknowledges more flits than are unacknowledged.
     - LL_Reset or reset
   * - ``UE_RETRY_ACK``
     - A Retry.Ack has an Echo_Eseq, Wr_Ptr or Num_Free_Buf out of range.
     - LL_Reset or reset
   * - ``UE_WRAP_VALUE``
     - An INIT.Param announces a wrap value below 22.
     - LL_Reset or reset
   * - ``UE_MSG_FIELD``
     - A host message has an unassigned snoop, GO or Cache Data opcode, a
       field that its class does not use is not zero, a Cache Data message
       carries 32 bytes, or a Mem Data message's opcode disagrees with the
       flit's ``be`` (``MEM_WR`` with a byte-enable chunk, ``MEM_WR_PTL``
       without one).
     - LL_Reset or reset

The two INIT.Param rules follow the CXL.cache/CXL.mem link layer notes, section
Link Layer Initialization. :ref:`values-from-far-end` gives the range of every
field that the far end sends and the cause that each value out of range raises.
A flit or Retry flit refused this way changes no counter.

Protocol errors
---------------

The trackers check the messages they receive and the requests of the cache,
against the state they hold. A host message that fails a check is dropped and
its credit is returned, and a second cache request to one line is completed
with an error. In both cases the link stays up and a bit in the protocol error
status register is set. The outcome at the ports is given in :ref:`interface`.
A fault that a message shows by itself is refused by the link layer first
(``UE_MSG_FIELD``), so such a message never reaches a tracker.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Status bit
     - Event
   * - ``mem_tag_reuse``
     - A host memory request or write carries a tag already in flight.
   * - ``mem_tag_range``
     - A host memory request or write carries a tag at or above
       ``MEM_TRACKERS``.
   * - ``mem_unknown_opcode``
     - A Mem Req_Rsp or Mem Data message has an unknown opcode.
   * - ``cache_unknown_tag``
     - A GO or read data names a cache tracker entry with no request in
       flight.
   * - ``cache_class_absent``
     - A cache-class message arrived in a build with ``CACHE_EN`` at 0.
   * - ``cache_second_req``
     - The cache presented a second request for a line with one pending.

Poison and AXI response errors are not errors of the block. They pass through
as :ref:`interface` describes.

.. _link-down-and-restart:

Link down and restart
---------------------

The link goes down after an uncorrectable event, on LL_Reset, and when the
far end announces a fresh link layer. It is also down from reset until the
first initialization completes. A retrain is not a link down, because the link
layer keeps its state across it.

When the link goes down, the flit stream stops carrying protocol flits and the
link layer is cleared, which empties the replay buffer, the sequence numbers,
the credits and the class queues. The trackers then complete or drop
everything outstanding, the AXI4 manager drains, and the accelerator cache is
flushed. What each port does during this time is given in
:ref:`interface`. The link
layer restarts initialization only once the drain and the flush are complete,
and the link status register shows the drain while it runs.

After an uncorrectable event the link layer stays down until you write
LL_Reset or reset the block. After LL_Reset, or when the far end announced a
fresh link layer, it restarts by itself. A link layer that restarts for any of
these reasons announces itself as fresh over the sideband, so the far end
clears its own link layer instead of treating the restart as a retrain. This
extends the LL_Reset bit of the CXL.cache/CXL.mem link layer notes (section
CXL Link Layer Control and Status Register), because you do not need to
quiesce traffic before you write LL_Reset. LL_Reset restarts the training of
the lanes from the start in every training state, so the far end hears the
flag, and answers a flag of its own, while this end's link layer is still
down.

Resets
------

The block has two reset inputs and one link-layer reset bit. Each can be used
alone, in the middle of traffic.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * -
     - ``por_rst_ni``
     - ``rst_ni``
     - LL_Reset
   * - Asserted
     - Asynchronously
     - At the second rising edge that samples it low
     - By an APB write of 1
   * - Released
     - Three rising edges after it rises
     - At the second rising edge that samples it high
     - By hardware, once the link layer has been cleared
   * - Sticky register fields
     - Reset
     - Kept
     - Kept
   * - Other register fields
     - Reset
     - Reset
     - Kept
   * - Lanes and training
     - Reset, then trained from the start
     - Reset, then trained from the start
     - Retrained
   * - Link layer
     - Reset
     - Reset
     - Cleared
   * - Trackers, AXI4 and cache ports
     - Reset, with the subordinate and the cache
     - Reset, with the subordinate and the cache
     - Link down, drained and flushed
   * - Far end
     - Sees a fresh link layer
     - Sees a fresh link layer
     - Sees a fresh link layer

``clk_i`` must run while ``rst_ni`` is low, and ``rst_ni`` must stay low for at
least one cycle to be seen. ``por_rst_ni`` needs no clock to assert.

Functional reset sequence
~~~~~~~~~~~~~~~~~~~~~~~~~

``rst_ni`` does not reset the functional logic directly. It is sampled by two
flops, and the functional reset is the second of them. ``por_rst_ni`` resets
the first flop, and the released power-on reset clears the second, so the
functional reset never ends before the power-on reset. The functional reset
comes from that one flop and from no gate, so no two flops that change at the
same clock edge can put a pulse on it. Sticky fields are not reset by ``rst_ni``, but they capture values
from logic that is. If that logic were reset asynchronously, a reset edge close
to a clock edge could make a sticky error log capture a false or metastable
value. Sticky fields therefore stop taking hardware and APB writes at the first
flop, one cycle before the functional reset asserts, and no asynchronous reset
edge reaches their data inputs. An access whose access phase ends at the first
edge that samples ``rst_ni`` low completes normally, and a sticky field that it
writes keeps the value. Accesses in later cycles are refused.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Rising edge
     - After ``rst_ni`` falls
     - After ``rst_ni`` rises
   * - None (as ``rst_ni`` falls)
     - The AXI4 and cache ports close.
     - Nothing changes.
   * - First
     - Sticky fields stop taking writes.
     - Nothing changes.
   * - Second
     - The functional reset asserts.
     - The functional reset ends, the ports reopen and sticky fields take
       writes again.

``por_rst_ni`` stays fully asynchronous. It resets the sticky fields and
everything else at once: its own two flops and the first flop of ``rst_ni``
directly, and the second flop of ``rst_ni`` through the first of them. Its
release is synchronized by its two flops, whose second one (the released
power-on reset) rises two rising edges after ``por_rst_ni`` rises. The second
flop of ``rst_ni`` is held clear until then and takes the first one at the next
edge, so with ``rst_ni`` high the functional reset ends three rising edges after
``por_rst_ni`` rises. When ``por_rst_ni`` rises with ``rst_ni`` high, its first
flop and the first flop of ``rst_ni`` are released by the same edge. Close to
a clock edge they can resolve a cycle apart, and the release then takes four
rising edges instead of three. The functional reset, the sticky writes and the
ports wait for the released power-on reset in either case, so none of them
ends before the sticky fields leave reset, and an access in the extra cycle is
refused with PSLVERR.

The ports close on ``rst_ni`` itself, without waiting for a clock edge, because
the AXI subordinate and the cache are reset by the same signal and drop their
valid outputs at once. Only the port enables use the raw input. Besides the
first flop, only registers that the functional reset clears two edges later
take values formed from the port enables.
