Protocol models
===============

The link retry handshake and the cache snoop-conflict rule are checked with the
explicit-state model checker rumur before the RTL of ``jy_llr``'s retry state
machines and ``jy_cachetrk``'s conflict logic is written. The models are in
``model/``. You run them with ``make model``, which calls ``model/run.sh``. The
script generates the C verifier, compiles it with ``gcc -O2 -mcx16``, runs it with
deadlock detection set to ``stuck`` and a limit of 300 seconds, and exits non-zero on
any violated assertion or invariant, deadlock, failed liveness property or run that
does not finish. Set ``MODEL_BUILD`` to choose the build folder.

The rules that the models forced are listed under `Rules fixed by the models`_. They
are part of the specification.

Retry model
-----------

``model/retry.m`` contains both ends of the link. Each end has a transmitter (replay
buffer, write pointer, unacknowledged count, remote retry state with a pending
Retry.Ack and a replay pointer, data-owed state) and a receiver (Eseq, local retry
state machine, Num_Retry and Num_Phy_Reinit, acknowledgment count, discard count,
data-owed state, receive queue and credit return). A channel in each direction
delivers flits in order. A fault is either a flit in flight that turns into a CRC
error (any kind, Retry flits included) or a corrupted Retry.Idle in an idle gap.

.. list-table:: Retry model sizes
   :header-rows: 1

   * - Parameter
     - Model
     - Design
   * - Wrap value W (entries W + 1)
     - 4 (5)
     - 255 (256)
   * - Retry.Frame flits F
     - 1
     - 4
   * - Flits acknowledged by Ak
     - 2
     - 8
   * - Ack Force Threshold and flush condition
     - 2 acknowledgments or any credit
     - 0x10, and flush timer 0x20
   * - Messages per direction
     - 1, either a header alone or a data header that owes one all-data flit
     - unbounded
   * - Credit returns per end besides the message (initial grant)
     - 1
     - per class
   * - Faults (CRC errors and early timeouts)
     - 2
     - unbounded
   * - Flits in flight per direction
     - 4
     - wire and pipeline
   * - Num_Retry limit, Num_Phy_Reinit limit
     - 1, 1
     - 8, 4

Each flit carries its sequence number as a checker field, which the protocol itself
never reads. The model checks:

* every message is delivered exactly once and in order (message id at delivery),
* an accepted retryable flit has the sequence number the receiver expects,
* no write hits a replay entry that holds an unacknowledged flit, and at most W flits
  are unacknowledged,
* no acknowledgment frees more entries than are in use,
* nothing is accepted before INIT.Param, and a second INIT.Param is never seen,
* a Retry.Req always lies in the unacknowledged range,
* a flit the receiver does not expect at that point (all-data flit with nothing owed,
  header flit with data owed, a replayed flit that was acknowledged already) is an
  assertion,
* the link never reaches the reinitialization limit within the fault budget,
* no reachable state is stuck before every message is delivered, and (liveness) from
  every reachable state all messages can still be delivered.

The retry timeout is a nondeterministic event, enabled only while the receiver waits
for a Retry.Ack. It is free when neither the Retry.Req, nor the Retry.Ack, nor a due
Retry.Ack is under way, because the real timeout (512 cycles) is much longer than
the round trip. Otherwise it is an early timeout and uses one fault.

The model leaves out the following:

* the wrap value 9 before INIT.Param is applied (both ends use W from the start, and
  INIT.Param carries the same W),
* LL_Init_Stall and LL_Crd_Stall, and credit counters on transmit (a transmitter
  always has credit, and credit return only triggers LLCRD),
* Retry.Idle after initialization, except as a corrupted flit,
* slot packing (a data message owes exactly one all-data flit),
* the link-down path at the reinitialization limit.

Snoop-conflict model
--------------------

``model/snoop.m`` contains two lines, the host home agent with one CPU core as the
other requester, the device's ``jy_cachetrk`` with two tracker entries and the REQ
port's held request, and the accelerator cache. The six channels (Cache Req, Cache
Rsp and Cache Data in each direction) are separate, so messages of different classes
overtake each other, and each delivers in order. The messages are those of the
specification: RD_SHARED, RD_OWN, CLEAN_EVICT, DIRTY_EVICT on REQ, SNP_DATA and
SNP_INV, GO_S, GO_E, GO_I and GO_WRITEPULL with the host completion id, read data,
RSP_I, RSP_S, RSP_I_FWD_M and RSP_S_FWD_M with snoop data, COMP_ACK, and WB_DATA with
the Bogus flag.

.. list-table:: Snoop model sizes
   :header-rows: 1

   * - Parameter
     - Model
     - Design
   * - Lines
     - 2
     - any
   * - Tracker entries (tags)
     - 2
     - 128
   * - Host completion ids
     - 2
     - host's choice
   * - Device requests, CPU accesses
     - 4, 2
     - unbounded
   * - Writes per line (data versions)
     - 2
     - unbounded
   * - Messages per channel
     - 2
     - credits

Each line carries a version number, raised by every write of the cache or the CPU
core. The model checks:

* single ownership: a line the cache holds in E or M, with no eviction pending, is
  recorded by the host as owned by the device, and a CPU write only happens with no
  device copy,
* every cached copy holds the latest version, every CPU read and every device read
  sees the latest version, and memory holds the latest version whenever the device
  neither owns the line nor is writing it back,
* write-back data is written to the line it belongs to,
* the host never has a snoop in flight for a line with an open completion (rule 1),
* every message arrives in a state that expects it (completion for a live tracker
  entry of the right request, read data once, snoop response and data for an open
  snoop, one queued request per line at the host),
* no reachable state is stuck before every request is complete.

The cache answers a snoop in the cycle it arrives, from its present state. The model
leaves out upgrades (RD_OWN from S), poison, GO_ERR, link down and the cache's own
replacement policy. Snoop delivery, the cache's answer and the tracker's compare are
one step, so the cycle-level compare pipeline is not covered by this model.

Results
-------

Measured by ``make model`` on the build machine (8 cores):

.. list-table:: Model runs
   :header-rows: 1

   * - Run
     - Properties
     - States
     - Rules fired
     - Time
   * - ``retry_safety`` (``retry.m``)
     - invariants, assertions, deadlock
     - 20,552,741
     - 61,645,569
     - 59 s
   * - ``retry_liveness`` (``retry.m`` with no credit grant)
     - as above plus liveness
     - 461,213
     - 1,257,426
     - 4 s
   * - ``snoop`` (``snoop.m``)
     - invariants, assertions, deadlock
     - 1,021,921
     - 3,032,861
     - 12 s

The whole run takes about 100 s. The liveness property is checked on the smaller
configuration because rumur's liveness pass does not finish within 300 s on the full
one. The full configuration is still checked for deadlock.

Rules fixed by the models
-------------------------

Link retry:

#. A Retry.Req or Retry.Ack is acted on only when the flit received just before it was
   a CRC-good Retry.Frame. Otherwise it is dropped without an error, and the requester
   recovers on its timeout.
#. A Retry.Req does not acknowledge anything. Replay buffer entries are freed only by
   Ak and by LLCRD Full_Ack. An implicit acknowledgment by Eseq would free entries a
   second time when an LLCRD that was in flight is replayed later.
#. The transmitter checks a Retry.Req against the range from its oldest
   unacknowledged sequence number to its write pointer, both ends included. Eseq equal
   to the write pointer means nothing to replay.
#. When the transmitter accepts a Retry.Req it builds the Retry.Ack at once:
   Wr_Ptr is its write pointer, Echo_Eseq is the Req's Eseq, and Num_Free_Buf is
   W minus the unacknowledged count, so the empty entry is not counted. The receiver
   acts only on Echo_Eseq and records Wr_Ptr and Num_Free_Buf.
#. A Retry.Req received while a Retry.Ack is due or a replay runs cancels it. The new
   Retry.Ack follows, and the replay restarts from the new Eseq.
#. The remote and local retry state machines are independent. A transmitter whose own
   receiver waits for a Retry.Ack still answers a Retry.Req. A Frame and Req sequence
   and a Frame and Ack sequence are never interleaved, and either may go first.
#. New flits wait while a Retry.Ack is due or a replay runs (Retry flits first, then
   replay, then new flits). Entries acknowledged after the Retry.Ack was built are
   still replayed from the buffer, which no new write has touched, and the receiver
   discards them by the Echo_Eseq count.
#. A Retry.Ack is accepted in every local state. In the request and waiting states it
   returns the receiver to normal and clears Num_Retry. In every state it sets the
   discard count to (Eseq - Echo_Eseq) mod (W + 1), replacing any count still running.
#. While the receiver waits for a Retry.Ack, CRC errors and retryable flits are
   ignored. Retry.Req is sent again only on the timeout, with Num_Retry incremented.
#. A retrain loses every flit in flight in both directions, so both receivers enter
   the request state after it (the far end treats the retrain as a CRC error). The end
   that reached the retry limit clears Num_Retry and increments Num_Phy_Reinit.
#. A transmitter sends Retry.Idle until it has sent INIT.Param, and INIT.Param once its
   receiver has taken one CRC-good flit. It sends no other retryable flit before its
   INIT.Param.
#. Full_Ack LLCRD needs two free entries (the empty one and itself), so two of them can
   use the reserve. A credit-only LLCRD, a protocol flit and an all-data flit need
   1 + 2 + 1 free entries, plus the flits that will still be owed after them.
#. A protocol flit carries Ak whenever at least 8 acknowledgments are pending, and the
   piggybacked credits clear the pending credit return.

Snoop conflict:

#. The host takes a device request off the Cache Req channel at once into a per-line
   queue and serves it when the line has no open transaction. Holding it in the
   channel would block requests to other lines.
#. The host must accept snoop data (SNP_DATA data on Cache Data) before the snoop
   response, because the two classes are not ordered. A snoop finishes when the
   response has arrived and, for RSP_I_FWD_M and RSP_S_FWD_M, the data too.
#. CLEAN_EVICT is sent for a line in S or E, and the cache invalidates the line when it
   raises the request. The host answers GO_I, and that completion needs no closing
   message, so its id is free at once.
#. DIRTY_EVICT is sent for a line in M. The cache keeps the data in its eviction
   buffer until the eviction completes, and may not write the line meanwhile.
#. A snoop response gives a line away when it is RSP_I or RSP_I_FWD_M. Only those
   responses mark a pending DIRTY_EVICT. After RSP_S_FWD_M the cache keeps S and the
   write pull takes the data from the cache.
#. The host matches CompAck and WB_DATA by completion id only, never by tracker index.
   The device frees a tracker entry when it sends the last message of the transaction.
#. A read's tracker entry stays allocated until its CompAck is sent, which can be
   after the cache has taken the completion and raised its next request for the line.
   The next request then takes another entry.
#. The tracker allocates the lowest free entry.

Counterexamples and fixes
-------------------------

These counterexamples came up while the models were written. Each has a directed test
description in ``dv/tests/cases``.

.. list-table::
   :header-rows: 1

   * - Counterexample
     - Fix
     - Test
   * - A second Retry.Req, sent after a timeout, reaches the transmitter after the
       first replay was acknowledged. The replay range then holds entries already
       freed.
     - Rule 7 of the link retry rules: no new write during a replay, freed entries are
       replayed and discarded by the Echo_Eseq count.
     - ``model_cex_replay_freed_entry.txt``
   * - Snoop data arrives at the host before the snoop response and is rejected.
     - Rule 2 of the snoop rules.
     - ``model_cex_snoop_data_first.txt``

Checks against removed rules
----------------------------

Each rule below was removed from a copy of the model in the build folder, and the
copy was run at the sizes above with the liveness property left out. The length
counts the start state and every rule fired.

.. list-table::
   :header-rows: 1

   * - Rule removed
     - Result
     - Length
     - Test
   * - Data-owed term of the protocol flit reserve (design review finding DR2)
     - deadlock, both ends with data owed and three free entries
     - 22
     - ``model_cex_data_owed_reserve.txt``
   * - Echo_Eseq discard (DR4, late Retry.Ack after a timeout)
     - sequence out of step, a replayed flit taken as new
     - 30
     - ``model_cex_late_retry_ack.txt``
   * - Retry timeout and resend (CRC error on a Retry.Ack)
     - deadlock, receiver waits for a Retry.Ack that was corrupted
     - 23
     - ``model_cex_retry_ack_crc.txt``
   * - Host matches write-back data by tracker index instead of completion id
     - line A's write-back data written to line B
     - 33
     - ``model_cex_tag_reuse.txt``
   * - Compare against a DIRTY_EVICT held valid on REQ (DR7)
     - memory overwritten with a stale version
     - 37
     - ``model_cex_held_dirty_evict.txt``

The model reaches these cases with every rule in place, shown by a probe invariant
that fails on them: a corrupted INIT.Param replayed after a Retry.Ack (11 steps), a
late Retry.Ack that discards replayed flits (25 steps), both ends with W flits
unacknowledged (24 steps), and an acknowledged entry replayed (35 steps). The
corrupted INIT.Param case has the test ``model_cex_init_param_replay.txt``.

Three removals were not caught at these sizes:

* Ignoring errors while waiting for a Retry.Ack (DR4, corrupted Retry.Frame): with the
  Echo_Eseq discard in place, a second Retry.Req is harmless, and the model passes.
  The rule is kept because it bounds the number of Retry.Reqs.
* The empty entry (DR3, all W + 1 unacknowledged): the run finished without an error.
  With one message per direction the buffer never reaches W + 1 with a Retry.Req for
  its oldest entry. The invariant of at most W unacknowledged flits still holds in the
  shipped model and is also asserted in the RTL.
* Credit-only LLCRD using the reserve: the run did not finish within 200 s, because
  the extra LLCRDs enlarge the state space. The case of outages in both directions
  while credit-only LLCRDs fill the buffer is therefore not yet shown by the model.

Not yet modelled
----------------

The cycle-level model of ``jy_cachetrk``'s compare pipeline is not written. The
recommended pipeline, which that model should check, compares in one cycle and marks
in the same cycle: the snoop response on the cache's RSP port is compared with the
registered entry table and with the REQ port's held request, and the mark is written
at the end of that cycle. A request allocated in the same cycle takes the mark from
the compare result through a bypass into the new entry, because the entry table read
does not yet show it.
