.. _lane-phy:

Lane PHY and training
=====================

The logical PHY sits between the link layer and the lane SerDes. On transmit,
``jy_lphy_tx`` takes 528-bit flits from ``jy_llctl``, cuts them into 512-bit
words (256-bit at x8), scrambles each 32-bit lane word and places it on a
physical lane. On receive, ``jy_lphy_rx`` finds the word boundary of every
lane, removes the lane skew, maps physical lanes back to logical lanes,
descrambles and reassembles the flits. ``jy_train`` brings the link up over the
lanes and a one-wire-each-way sideband, chooses the lane map, repairs a failed
lane with a spare, degrades to x8 and retrains on request.

Both ends of a link run the same logic. Everything below is what you need to
build the far end, for example in a reference model, from this page alone.

Lane words and bit order
------------------------

Every lane carries one 32-bit word per ``clk_i`` cycle. Bit 0 of a lane word is
sent first on the wire. The receiver accepts the word boundary anywhere in the
bit stream, so the lane SerDes need not align words.

A flit is a stream of 528 bits, flit bit 0 first. Flits follow each other in
the stream with no gap. The stream is cut into words of 512 bits at x16 and 256
bits at x8, word bit 0 being the earliest stream bit. Logical lane ``n`` carries
word bits ``32n+31`` to ``32n``, so lane word bit ``i`` is word bit ``32n+i``.
At x8 only logical lanes 0 to 7 are used.

Gearbox
~~~~~~~

The transmitter holds the stream bits that did not fit into the last word (the
residue). At the start of data the residue is empty. In each data cycle it
takes a new flit only if the residue is shorter than a word, appends the flit
behind the residue, and sends the first word of the result. This gives a fixed
schedule that repeats every 33 cycles from the first data word (phase 0):

.. list-table::
   :header-rows: 1
   :widths: 15 35 50

   * - Width
     - Flits taken
     - Phases that take a flit
   * - x16
     - 32 in 33 cycles
     - every phase except 32
   * - x8
     - 16 in 33 cycles
     - even phases 0 to 30

The receiver runs the mirror image: it appends each data word to its residue
and delivers a flit whenever the residue then holds 528 bits or more. At x16 no
flit completes on phase 0, and every other word completes one.

With 256-byte flits both gearboxes are bypassed and the lanes carry beats on
word boundaries (see :ref:`flit256-lane-phy`).

Scrambler
~~~~~~~~~

Data words are scrambled per logical lane with an additive scrambler. Training
words are sent in the clear. Each logical lane has a 23-bit Galois LFSR with
the polynomial x^23 + x^21 + x^16 + x^8 + x^5 + x^2 + 1. One step does the
following, where ``s`` is the state:

#. The output bit is ``s[22]``.
#. ``s`` is shifted left by one, dropping bit 22 and filling bit 0 with 0.
#. If the output bit was 1, ``s`` is XORed with ``0x210125``.

Lane word bit ``i`` is XORed with the output of step ``i`` (bit 0 with the first
step), so the state advances 32 steps per word. The state is loaded with the
seed of the logical lane for the first data word after the start-of-data
marker and advances on every data word, including the words in which the
transmitter takes no flit. The seed of logical lane ``n`` is
``0x1DBFBC ^ ((n * 0x0A1B3) mod 2^23)``. The scrambler follows the logical lane,
so a changed lane map does not change the keystream.

.. list-table:: Check values (keystream words, bit 0 is the first step)
   :header-rows: 1
   :widths: 20 20 30 30

   * - Logical lane
     - Seed
     - First data word
     - Second data word
   * - 0
     - ``0x1DBFBC``
     - ``0x9894BD6C``
     - ``0xCED8C653``
   * - 1
     - ``0x1D1E0F``
     - ``0xDA203DEC``
     - ``0xBCBEB14B``
   * - 15
     - ``0x14C6C1``
     - ``0xDA4AE584``
     - ``0x60779F16``

Training words
--------------

Training words are unscrambled lane words. The marked words carry a lane
number ``L`` in bits 4 to 0 and its complement in bits 9 to 5.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Word
     - Value
     - Use
   * - Lock
     - ``{16'hB38F, 6'h2C, ~L, L}``
     - Word alignment and lane identity. ``L`` is the physical transmit lane
       number (0 to 17), so lane 0 sends ``0xB38FB3E0``.
   * - Deskew marker
     - ``{16'hC6A5, Q, ~L, L}``
     - Sent every 16 cycles in the deskew pattern. ``Q`` is a 6-bit sequence
       number that counts up by one per marker and wraps. ``L`` is the logical
       lane number.
   * - Start of data
     - ``0x7E3C4DB2``
     - Sent once on every used lane. The next word is the first data word.
   * - Idle
     - ``0x00000000``
     - Unused lanes, and every lane while a transmitter is in reset or
       failed.

The lock word was chosen so that no rotation of it by 1 to 31 bits passes the
lock check for any lane number, so a lane sending lock words aligns at exactly
one offset.

The transmit patterns are the following. ``jy_train`` selects one on
``tx_pattern_o``.

.. list-table::
   :header-rows: 1
   :widths: 18 41 41

   * - Pattern
     - Used lanes
     - Other lanes
   * - ``TP_IDLE``
     - Idle
     - Idle
   * - ``TP_LOCK``
     - Lock word with the physical lane number, on every physical lane
     - (all lanes are sent)
   * - ``TP_DESKEW``
     - A deskew marker in the first cycle of the pattern and every 16 cycles
       after it (sequence number 0 first), the lock word in the other cycles
     - Idle
   * - ``TP_SOD``
     - Start-of-data word, for exactly one cycle
     - Idle
   * - ``TP_DATA``
     - Scrambled data words
     - Idle

A physical lane is used when its entry in the transmit lane select is below
the width (16, or 8 at x8). The entry names the logical lane that the physical
lane carries.

Receive path
------------

Word alignment
~~~~~~~~~~~~~~

While ``align_enable_i`` is high, each physical lane looks for lock words in
the 63 bits made of the current word and bits 31 to 1 of the previous one, at
each of the 32 possible offsets. The alignment of a lane has two phases.

#. Search. A lane is aligned once four consecutive words show a lock word at
   the same offset with the same lane number, and ``lane_id_o`` then gives
   that number. A word with no lock word sets the count back to zero, and a
   lock word at another offset or with another number starts a new count of
   one there.
#. Aligned. The lane now checks each word at its own offset only. A word that
   is not the lock word with its own lane number is a miss, whatever it holds,
   and a lock word clears the count of misses. The 16th consecutive miss ends
   the alignment, and the search starts again with the next word.

The search starts afresh, with every lane unaligned, in the first cycle in
which ``align_enable_i`` is high. When ``align_enable_i`` falls, the offset, the
lane number and the alignment are frozen. ``lane_aligned_o`` is the alignment
gated by ``lane_lock_i``, so it drops at once with the SerDes lock.

The numbers have a wide margin against random bit errors. The testbench lane
model flips at most one bit per cycle in each direction, on a lane and bit
drawn at random, with a probability of ``error_ppm`` / 10^6 per cycle. At
``+error_ppm=100000`` a given word of a lane is hit with a probability of
1/180, so 16 misses in a row on a working lane have a probability of about
10^-36 per word. The highest rate that the tests use, 10^6 ppm during an
outage, hits a word with a probability of 1/18 and gives about 10^-20. A single
bit error cannot move an aligned lane either, because the complement check
rejects a lock word with one wrong lane number bit, and every rotation of a
lock word by 1 to 31 bits differs from every lock word in at least 4 bits. The
search needs four clean words in a row, which is the case on 79% of tries at
1/18 and on 98% at 1/180, so a lane still aligns within a few cycles of the
first lock word.

A dead or stuck lane soon shows no alignment. A lane without SerDes lock
shows none at once. A lane that carries a constant word, such as all zeros or
all ones, never shows a lock word, so it never aligns, and a lane that stops
while it is aligned loses its alignment 16 words later, about 18 cycles after
the first bad word reaches its input.
Note that a lane that keeps repeating one received lock word cannot be told
from a working lane by its lock words. It fails the deskew, which then fails
the attempt (see `Failures`_).

The aligned word always ends in the current input word, so a bit offset costs
at most one cycle of extra delay on that lane. The offset is applied as the
lane word is registered, to the incoming word and the one before it. The
deskew, descrambler and gearbox therefore start from the aligned word
register, and the shift adds no cycle. While the offset still moves during the
search, the registered word follows it one cycle late.

Deskew
~~~~~~

Deskew works on logical lanes, after the lane map. When ``deskew_start_i``
pulses, the receiver waits for a deskew marker on any used lane and reads its
sequence number ``Q``. It then records, for each used lane, the cycle in which
the marker with sequence number ``Q + 1`` arrives, within a window of 32 cycles.
Each lane is delayed by the difference between the latest arrival and its own,
so all lanes line up with the latest one. ``deskew_done_o`` rises when this is
set, and stays high until the next start or alignment.

``deskew_fail_o`` rises instead if no marker arrives within 64 cycles, if a lane
misses its marker in the window, if a marker carries the wrong logical lane
number, or if the arrivals are spread over more than 7 cycles. Seven cycles
cover 6 cycles of lane skew plus a bit offset. Because every lane is measured
on the same marker, a larger skew is reported as a failure and never
mistaken for a smaller one.

Start of data and data mode
~~~~~~~~~~~~~~~~~~~~~~~~~~~

After the deskew is done, the receiver watches the deskewed lanes for the
start-of-data word on every used lane at once, pulses ``sod_o`` and treats the
following words as data. It leaves data mode when ``align_enable_i`` or
``deskew_start_i`` is raised, or when every used lane shows a lock or idle word
in the same cycle, which is how it sees the far end stop for a retrain. A
partial flit is then dropped. Only flits whose every bit arrived in data words
are delivered.

Transmit interface
------------------

``jy_lphy_tx`` registers the lane words, so a flit presented with
``flit_valid_i`` in the cycle it is taken is in the lane output register at the
end of that cycle. When the gearbox holds its last bits, they leave in the
next word.

``take_o[k]`` high means that a flit presented ``k`` cycles from now will be
taken (k = 0, 1, 2). The transmitter runs ``tx_pattern_o`` through two
registers before it reaches the lanes, which is what lets it predict the takes.
``take_o[2]`` first rises in the same cycle as ``phy_up_o``, and the
start-of-data word reaches the lanes 3 cycles after ``tx_pattern_o`` shows
``TP_SOD``. The link layer must present a flit in every cycle in which
``take_o[0]`` is high. If it presents none, the transmitter sends a Retry.Idle
flit in its place, with the retry CRC mark, so the far end sees a valid flit
and no CRC error.

Sideband
--------

Each end sends on ``sb_tx_o`` and receives on ``sb_rx_i``, which passes through a
two-flop synchronizer. The line idles high. One bit lasts 8 ``clk_i`` cycles
(50 Mb/s at 400 MHz), and a frame is 61 bits (488 cycles), sent in this order:

#. Two start bits (0).
#. The four bytes of the message, byte 0 first. Each byte is sent bit 0 first
   and is followed by a mark bit (1) and a separator bit (0).
#. A stop bit (1) and 18 idle bits (1).

.. list-table:: Frame bits, in the order sent (``k`` = 0 to 3)
   :header-rows: 1
   :widths: 25 75

   * - Frame bits
     - Content
   * - 0 and 1
     - Start bits, 0
   * - ``2+10k`` to ``9+10k``
     - Message bits ``8k`` to ``8k+7``
   * - ``10+10k``
     - Mark of byte ``k``, 1
   * - ``11+10k``
     - Separator of byte ``k``, 0
   * - 42
     - Stop bit, 1
   * - 43 to 60
     - Idle bits, 1

The receiver counts the cycles in which the line is high and clears the count
on every low cycle. It is armed when the count has reached 136 (17 bit times).
An armed receiver takes the first low cycle as the start of a frame. It checks
that the line is still low 4 cycles later, in the middle of the first start
bit, and then samples frame bits 1 to 42 every 8 cycles, bit ``n`` at ``4+8n``
cycles after the first low cycle. The line must also keep its value from 2
cycles before to 2 cycles after every sample, from the start bit to the stop
bit. A frame that breaks this rule is unsteady.

The frame is valid when it is steady, the second start bit and every
separator are 0, every mark and the stop bit are 1, and the CRC matches.
``rx_valid_o`` or ``rx_error_o`` then pulses for one cycle, 4 cycles after the
stop bit sample. The receiver stops reading 2 cycles after the stop bit
sample, with a count of 0, and a failed start check also clears the count. In
both cases the receiver must see 136 more high cycles before it takes a start
bit again.

Between two frames the line is high for 145 cycles after the receiver stops
reading, so the receiver is armed 9 cycles before each start bit. Inside a
frame the longest run of ones is 9 bits (a byte of ones and its mark), so a
receiver that has missed a start bit only arms again in the idle bits at the
end of that frame. The receiver resynchronizes on every frame, so the two ends may
run on clocks that differ by a few hundred ppm.

Each end sends frames back to back, all the time. A frame carries the state of
the sender when the frame started.

.. list-table:: Message (byte ``k`` holds bits ``8k+7`` to ``8k``)
   :header-rows: 1
   :widths: 15 15 70

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - state
     - Training state of the sender, from the table below. The state is also
       the message type.
   * - 4
     - fresh
     - The sender's link layer is fresh (``ll_fresh_i``): it was reset or
       LL_Reset and has not yet sent INIT.Param. Some frames carry it as 0
       while the link layer is fresh (see `Fresh link layer`_).
   * - 5
     - x8
     - The width the sender chose. Valid in MAP and later states.
   * - 23:6
     - lanes good
     - Bit ``6+t`` is 1 when the sender's receiver aligned a lane carrying lock
       words with lane number ``t``, that is, when the far end's transmit lane
       ``t`` works. Valid in REPORT and later states. HELLO and LOCK frames
       carry the 256-byte flit bits of :ref:`flit256` here instead.
   * - 31:24
     - CRC
     - CRC-8 of bits 23 to 0, taken bit 0 first, polynomial ``0x07``,
       initial value ``0xFF``, shifted out of bit 7, no reflection and no final
       XOR. For example, state LOCK with the fresh flag (``0x000012``) gives
       ``0xFC``.

.. list-table:: Training states
   :header-rows: 1
   :widths: 8 15 20 57

   * - Value
     - State
     - Lanes send
     - Meaning of a frame in this state
   * - 0
     - RESET
     - ``TP_IDLE``
     - The sender has just left reset.
   * - 1
     - HELLO
     - ``TP_LOCK``
     - The sender is alive and has not heard this end since it (re)started.
   * - 2
     - LOCK
     - ``TP_LOCK``
     - The sender has heard this end and is aligning its receive lanes.
   * - 3
     - REPORT
     - ``TP_LOCK``
     - The lanes good field holds the sender's report.
   * - 4
     - MAP
     - ``TP_LOCK``
     - The sender is building its lane maps.
   * - 5
     - DESKEW
     - ``TP_DESKEW``
     - The sender sends deskew markers on the mapped lanes and measures the
       skew of this end's lanes.
   * - 6
     - DESKEWED
     - ``TP_DESKEW``
     - The sender's receiver is deskewed.
   * - 7
     - ACTIVE
     - ``TP_SOD``, then ``TP_DATA``
     - The sender has sent its start of data and sends flits.
   * - 8
     - FAILED
     - ``TP_IDLE``
     - Training failed at the sender. It counts as state 0 when the states
       are compared.

Corrupted frames
~~~~~~~~~~~~~~~~

A bit error on the sideband inverts the line for up to one bit time (8
cycles), starting at any cycle. The receiver never takes a frame as valid
when one or two such errors hit it, or the idle bits before it. Note that the
argument below holds for every message value and does not count on the CRC
for a frame that the receiver reads out of step.

While the receiver samples in step with the sender, an error changes at most
one sample, because the samples are 8 cycles apart. An error in the message
then fails the CRC, which detects every error of up to three bits in the 32
message bits, and an error in a start, mark, separator or stop bit fails the
framing check. An error in the first start bit that covers its middle fails
the start check.

An error can also move the start of the receiver. When it moves by 2 to 5
cycles, the edge from each mark to its separator falls within 2 cycles of a
sample, so the frame is unsteady at four places and one more error cannot
make it steady. The steadiness rule exists for this case. Without it, the
samples would lie on the bit edges, and because the synchronizer places each
edge to within a cycle, each sample could read either of two bits. A move of
6 cycles or more makes the receiver sample every bit a whole bit out of step.
A framing fault is a sampled start, mark, separator or stop bit with the
wrong value. The table lists every way to read a frame a whole bit or more
out of step and the framing faults that such a read always has, whatever the
message.

.. list-table:: Reads out of step
   :header-rows: 1
   :widths: 30 12 58

   * - Read
     - Errors
     - Framing faults
   * - One bit early
     - 1
     - 5. An error in the last 9 cycles of the idle bits starts an armed
       receiver early. It reads each mark where it expects the separator, and
       the last separator as the stop bit.
   * - One bit late
     - 1
     - 4. An error that hides the start of the first start bit for 6 cycles
       or more makes the receiver start on the second one. It reads each
       separator where it expects the mark.
   * - Two bits early
     - 2
     - 1. The receiver is armed that early only when an error has already
       moved its read of the previous frame or made it miss that frame. It
       reads an idle bit as the second start bit.
   * - Two or more bits late
     - 2
     - 1. Both start bits are hidden, and the receiver starts on the first 0
       of byte 0, at most 11 bits late. It reads an idle bit as the separator
       of byte 3.
   * - From inside the frame
     - 2
     - 1. One error makes the receiver miss the start bits. It then arms
       inside the frame only when a second error turns a separator into a 1,
       which joins two runs of ones into 19 bits. Its separators are 10 bits
       apart, so one of them falls on the 19 stop and idle bits.

A single error therefore always fails the CRC or the framing check. Of two
errors, either both leave the read in step, or one moves the read and leaves
at least four faults for the other to clear, or both are needed to move it
and none is left for the last fault.

A frame that fails a check is counted by the frame error cover point of
``jy_train``, and a missed frame is not seen at all. Neither has any other
effect. The far end's state, fresh flag, width and lanes good keep the values
of the last valid frame.

One error costs at most two frames: the frame that it falls in, or the next
frame when the error falls in the idle bits after the stop bit and leaves the
receiver unarmed at the next start bit. A read one bit late can leave the
receiver armed only 1 cycle before the next start bit, so synchronizer jitter
can cost that frame as well. Two errors cost at most three frames. Three
errors can pass the framing checks, two that move the read two bits and one
that clears its last fault, and such a frame rests on the CRC alone.

The sideband error sweep (``sideband_errors`` and its ten further parts, run
by ``make test`` and ``make coverage``) checks the receiver against an encoder
of its own. It places one error at every bit position from the stop
bit before a frame to the end of that frame, 2, 4, 5 and 8 cycles long at every
cycle offset, over 17 message values. It then places two 8-cycle errors at
every pair of those positions, at four pairs of cycle offsets, over 4 of the
values. No wrong frame was taken, one error cost at most one frame and two
errors at most two. The test line is exact to the cycle. Edges that the
synchronizer places a cycle late are tried only on frames without errors, so
the steadiness rule rests on the argument above.

Training
--------

Sequence
~~~~~~~~

After reset ``jy_train`` spends one cycle in RESET and enters HELLO, so no
frame carries RESET after a reset. It then moves forward one state at a time, as
follows.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - State
     - Leaves for the next state when
   * - HELLO
     - any valid frame arrives, whatever state it shows.
   * - LOCK
     - the far end is in LOCK or later and this end has been in LOCK for 64
       cycles. The receive lanes are then judged (see below) and the result is
       frozen. An end whose last frame enabled 256-byte flits also waits for
       a HELLO or LOCK frame received since it entered HELLO.
   * - REPORT
     - a frame from the far end in REPORT or later has brought its lanes good
       field. If either report has fewer than 8 lanes, training goes to
       FAILED. Otherwise the width is x8 when either report has fewer than 16
       lanes, and x16 when both have 16 or more.
   * - MAP
     - the maps are built, in 18 cycles, and a whole frame has been sent in
       MAP.
   * - DESKEW
     - the receiver reports ``deskew_done_o``. ``deskew_start_o`` is pulsed once
       the far end is in DESKEW or later, so that its markers are on the wire.
   * - DESKEWED
     - the far end is DESKEWED or ACTIVE. This end then sends the start of data
       and enters ACTIVE.
   * - ACTIVE
     - (stays until a retrain)

``phy_up_o`` is high in ACTIVE from the cycle after the start of data, and the
flit stream in each direction starts with its own start of data. The two
directions come up within about one frame of each other.

Training returns to HELLO after a failed attempt, a retrain, a far end's
restart and the time limits of HELLO and FAILED (see `Failures`_). Every entry
to HELLO holds ``align_enable_o`` low for one cycle, so the receive lanes start
their search afresh and no alignment is kept from an earlier training.

Three rules make the exchange safe whichever end starts first and however
frames cross:

- A state after RESET is left only after one whole frame has been sent in it,
  so the far end always hears every state that carries information.
- Each state has a prerequisite, the far state that allowed this end to enter
  it (LOCK for REPORT, REPORT for MAP and DESKEW, DESKEW for DESKEWED,
  DESKEWED for ACTIVE). A far state whose own prerequisite is ahead of this
  end's state was sent before the far end heard of a restart here, and is
  ignored.
- A frame whose state is below the prerequisite of this end's state means the
  far end has restarted. This end then restarts too, from HELLO.

Lane judgment and lane maps
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A receive lane is good when, in the cycle in which training leaves LOCK, it is
aligned, locked, and not disabled by ``lane_disable_i`` (bit ``p`` for receive
lane ``p``). Training leaves LOCK only after 64 cycles in LOCK and a whole frame
sent in it, and only once it has heard the far end in LOCK or later. The far
end sends lock words on every lane from HELLO to MAP, so by then every working
lane has been aligned for hundreds of cycles, and the bit errors of a working
lane cannot end its alignment (see `Word alignment`_). A lane that has been dead
or stuck for the last 18 cycles of LOCK (16 misses and the input registers) is
judged bad. A lane that fails after the judgment is caught by the deskew or, in
ACTIVE, by its lost lock. The lanes good report is
indexed by the lane number that the good lanes carry, which is the far end's
physical transmit lane. If two receive lanes carry the same number, the lower
receive lane is used.

Both maps follow one rule, so that both ends agree without exchanging the map:
the logical lanes, 0 first, are given to the good transmit lanes in ascending
order of transmit lane number, until the width is filled. A failed lane is
skipped and the lanes above it move down by one, so the spares take the top
logical lanes.

- The transmit lane select applies the rule to the far end's report. Entry
  ``p`` is the logical lane of transmit lane ``p``, or 31 when the lane is
  unused.
- The receive lane map applies it to this end's own report. Entry ``n`` is the
  receive lane that carries transmit lane ``T(n)``, where ``T(n)`` is the
  transmit lane given logical lane ``n``. This one mux covers lane reversal,
  any other wiring order and the spares.

The width is changed only as the map completes, while the lanes carry lock
words.

Retrain, repair and degrade
~~~~~~~~~~~~~~~~~~~~~~~~~~~

In ACTIVE, a retrain starts from HELLO when one of these happens:

- ``phy_reinit_req_i`` pulses (from the replay logic);
- ``retrain_request_i`` pulses (from the registers);
- a receive lane in the map loses ``lane_lock_i``;
- a frame shows that the far end has restarted.

A retrain pulses ``corr_events_o.retrain``, drops ``phy_up_o`` and runs the
whole sequence again. The link layer keeps its state, and flits cut off in the
gearboxes are recovered by its replay. The receiver stops delivering flits as
soon as the far end's lock words reach it, so no garbled flit is delivered.

``phy_reinit_req_i`` restarts training from HELLO in every other state as
well, so that LL_Reset while the lanes train still gives the far end a whole
training in which to hear the fresh flag. The request wins over every other
move of its cycle, so ``phy_up_o`` never rises in the cycle after it. Outside
ACTIVE such a restart is neither a retrain nor a failed attempt, and it gives
no ``train_restart`` pulse. A far end that is further on restarts too when it
sees the HELLO frames (the third rule above).

A lane that failed shows up in the report of the next training, and the maps
move around it. ``corr_events_o.repair`` pulses when training ends at x16 with
a spare in use and the reports differ from those of the previous training.
``corr_events_o.degrade`` pulses when training ends at x8 after x16, or at x8
after reset. The next training after the lanes recover goes back to x16.

Failures
~~~~~~~~

Every state that waits on the far end has a time limit, counted from the
cycle in which the state was entered. The limits are whole numbers of frame
times (488 cycles).

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - State
     - Time limit (cycles)
     - On expiry
   * - HELLO
     - 15,616 (32 frames)
     - Training restarts from HELLO.
   * - LOCK, REPORT, DESKEW, DESKEWED
     - 15,616 (32 frames)
     - The attempt fails.
   * - ACTIVE, until the far end's start of data arrives
     - 5,368 (11 frames)
     - The attempt fails.
   * - FAILED
     - 7,808 (16 frames)
     - Training restarts from HELLO.

RESET lasts one cycle and MAP waits only for its own frame, so neither has a
limit. The timer of a state reads 0 in the cycle in which the state is
entered, and the limit expires in the cycle in which the timer reads the limit,
unless a rule of the sequence, a retrain, a failure or a request leaves the
state in that same cycle. The next state and the event show one cycle later. Every expiry loads ``phy_status_o.timeout_state``
(TIMEOUT_STATE in LINK_STATUS) with the expired state, and every expiry that
sends training back to HELLO pulses ``corr_events_o.train_restart``. Training
thus starts again by itself, without a register write or a request from the
far end. A restart from HELLO enters HELLO afresh, with its timer, its frame
announcement and the lane search started over.

An attempt also fails when the deskew fails or when the far end's width
differs from this end's. A failed attempt restarts from HELLO. The fourth
failed attempt in a row, or fewer than 8 good lanes in either report, ends in
FAILED instead, and the expiry that ends in FAILED gives no ``train_restart``
pulse. The count of failed attempts is cleared when training reaches ACTIVE or
FAILED. The expiry of HELLO, a far end's restart and a retrain are not failed
attempts.

On every entry, FAILED pulses ``uncorr_event_o`` with cause ``UE_TRAIN_FAIL``
and info ``{state, far lanes good count, own lanes good count}`` (4, 5 and 5
bits, low bits last), where the state is the one that failed. FAILED sends
idle words and starts again from HELLO when its limit expires.
``retrain_request_i`` or ``phy_reinit_req_i`` ends the wait at once, without a
``train_restart`` pulse. The link layer stays down after the uncorrectable
event until LL_Reset or reset, but the lanes train again by themselves.

The limits let the two ends find each other whatever either of them does:

- An end whose far end is not running waits in HELLO and restarts it every
  15,616 cycles. It never counts a failed attempt, so it never enters FAILED.
  The first valid frame in each direction after the far end starts moves both
  ends on.
- A far end that is reset during training sends HELLO frames. This end
  restarts from HELLO when it is in REPORT or later (third rule of the
  sequence), and waits when it is in HELLO or LOCK. A far end held in reset
  sends no frames, so this end loses at most one attempt, to the limit of the
  state it waits in, and then waits in HELLO.
- An end that hears FAILED frames enters LOCK and waits there. The far end
  leaves FAILED within 7,808 cycles, hears this end in LOCK within 1,018 cycles
  and is heard in LOCK 1,018 cycles later. The sum, 9,844 cycles, is 5,772
  cycles short of the limit of LOCK, so the end in LOCK does not fail an
  attempt while the far end is in FAILED, and the two ends cannot fail in
  turn.

Lost frames
~~~~~~~~~~~

Training acts only on valid frames. Every frame repeats the sender's state, so
a lost frame only delays what this end learns of the far end, by one frame
time (488 cycles). Each condition of the sequence asks for the far end to be
in a state or beyond it, so a far state whose frames were all lost is
learned from a later frame.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - State
     - Effect of a lost frame
   * - RESET, MAP, FAILED
     - None. These states wait for no frame.
   * - HELLO
     - The end stays in HELLO until the next valid frame, restarting HELLO
       at its time limit.
   * - LOCK, REPORT
     - The move waits for the next valid frame that shows the far end in
       LOCK (REPORT) or later.
   * - DESKEW
     - ``deskew_start_o`` waits for the next valid frame that shows the far
       end in DESKEW or later. The far end sends deskew markers until it
       has heard this end in DESKEWED.
   * - DESKEWED
     - The move to ACTIVE waits for the next valid frame that shows the far
       end in DESKEWED or ACTIVE.
   * - ACTIVE
     - None. A far restart is seen in the next valid frame, because the
       restarted end shows a state below DESKEWED until it has heard this
       end again.

Without lost frames, an end leaves HELLO, LOCK, REPORT and DESKEWED within two
frame times plus the sideband delay after the later of the two ends entered
it. With a 40-cycle wire and the synchronizer, that is 1,018 cycles, and 1,026
for HELLO, whose first frame starts up to 8 cycles after reset. DESKEW needs up
to 70 cycles more for the deskew measurement (1,088 cycles), and MAP needs up
to two frame times (976 cycles) to send a whole frame. Training from both ends
in reset to ACTIVE therefore takes at most 6,144 cycles.

A lost frame delays every later step by at most one frame time. Each bit error
on the sideband costs at most two frames, so it adds at most 976 cycles to
training, as long as no time limit expires.

Lost frames end an attempt only through a time limit. An end in ACTIVE waits
5,368 cycles for the far end's start of data, which the far end sends once it
has a valid frame from this end in DESKEWED or ACTIVE. Frames lost toward the
far end for more than 5,368 cycles at that point (11 frames in a row)
therefore fail the attempt. LOCK, REPORT, DESKEW and DESKEWED fail the attempt
after 15,616 cycles (32 frames). The end that failed restarts from HELLO, the
far end sees the restart in the next valid frame, and the next attempt has the
bounds above.

Fresh link layer
~~~~~~~~~~~~~~~~

Every frame carries the fresh flag of the sender's link layer, held at 0 in
the frames that the two rules below add. ``far_fresh_o`` pulses when the flag
rises from 0 to 1 in the valid frames from the far end, which happens when the
far end or its link layer was reset. After reset, this end takes the far end's
flag as already set.

The rules make sure that a reset gives the far end a rise even where the flag
would otherwise have gone from 1 to 1, and that no single lost frame can hide
it. One sideband bit error costs the far receiver at most two frames (see
`Corrupted frames`_), so the flag goes out at 0 in enough frames that the far
end takes at least one of them. It then stays at 1 until the link layer sends
INIT.Param. After a reset, and after LL_Reset in any state of the link layer
and of the training, the link layer can do that only after a whole training,
because LL_Reset restarts training from HELLO (see `Retrain, repair and
degrade`_). A whole training sends at least twelve frames before ACTIVE,
because each of its six states is left only after a whole frame in it, and
the frame that starts at that moment still shows it.

* A flag that falls is sent as 0 in at least three frames before it is sent
  as 1 again. A frame that the transmitter loads in the cycle of the fall
  counts as the first. A link layer that is reset less than a frame time
  after it sent INIT.Param therefore still gives the far end a rise, and the
  first frame with the flag at 1 after the fall starts at most four frame
  times (1,952 cycles) after the link layer reset.
* The first four frames after a reset of the end (``rst_ni``) carry the flag
  at 0, whatever the link layer's flag is. A reset that cuts a frame leaves
  the far receiver reading that frame, and it then misses the first frame
  after the reset while it arms again, and without errors it takes the
  second. A reset of one end therefore reaches the far end as a rise less
  than five frame times (2,440 cycles) plus the sideband delay after the
  reset ends, and one sideband bit error can add two frame times.

Two ends that leave reset together each miss the other's first frame and then
see the flag at 0 and 1, so each pulses ``far_fresh_o`` once while its link
layer is still down and fresh. That pulse clears nothing and logs no error.

Ports
-----

``P`` is the number of physical lanes, 16 + ``SPARE_LANES``.

.. list-table:: ``jy_lphy_tx``
   :header-rows: 1
   :widths: 25 8 67

   * - Port
     - Dir
     - Description
   * - ``flit256_i``
     - in
     - 256-byte flits in use, from ``jy_train``. Constant while the pattern
       is ``TP_DATA``.
   * - ``flit_valid_i``, ``flit_i``
     - in
     - Flit, or beat with 256-byte flits, offered by the link layer. Taken
       when ``take_o[0]`` is high.
   * - ``take_o[2:0]``
     - out
     - Take lookahead, see above.
   * - ``take_beat_o[1:0]``
     - out
     - Beat index of the take that ``take_o[2]`` announces, 0 outside data.
   * - ``pattern_i``
     - in
     - Transmit pattern from ``jy_train``.
   * - ``width_x8_i``
     - in
     - x8 width. Constant while the pattern is ``TP_DATA``.
   * - ``lane_select_i[P]``
     - in
     - Logical lane carried by each physical lane, 31 for none.
   * - ``lane_data_o[P]``
     - out
     - Registered lane words.

.. list-table:: ``jy_lphy_rx``
   :header-rows: 1
   :widths: 25 8 67

   * - Port
     - Dir
     - Description
   * - ``flit256_i``
     - in
     - 256-byte flits in use, from ``jy_train``. Constant in data mode.
   * - ``lane_data_i[P]``, ``lane_lock_i[P]``
     - in
     - Receive lane words and SerDes lock.
   * - ``align_enable_i``
     - in
     - Search for lock words. A rise starts the search afresh. Also ends data
       mode.
   * - ``lane_map_i[16]``
     - in
     - Receive lane of each logical lane, 31 for none. Constant in data mode.
   * - ``width_x8_i``
     - in
     - x8 width. Constant in data mode.
   * - ``deskew_start_i``
     - in
     - One-cycle pulse that starts a deskew measurement.
   * - ``lane_aligned_o[P]``, ``lane_id_o[P]``
     - out
     - Alignment and the lane number found on each physical lane.
   * - ``deskew_done_o``, ``deskew_fail_o``
     - out
     - Result of the last measurement (levels).
   * - ``sod_o``
     - out
     - One-cycle pulse on the start of data.
   * - ``flit_valid_o``, ``flit_o``
     - out
     - Registered received flit, or beat with 256-byte flits.
   * - ``beat_o[1:0]``
     - out
     - Beat index of ``flit_o`` with 256-byte flits, 0 in the 528-bit mode.

``jy_train`` drives the controls above, with ``rx_lane_map_o``,
``tx_lane_select_o``, ``width_x8_o`` (shared by both directions),
``tx_pattern_o``, ``align_enable_o`` and ``deskew_start_o``. Its other ports
are listed in the interface description. ``phy_status_o`` reports the training
state, the state whose time limit expired last (0 if none since reset), the
width, the failed flag, the raw lane locks, the good receive lanes (by
physical lane), the receive lane map, and the 256-byte flit bits of both
ends with the mode in use. ``flit256_o`` gives that mode to both lane units
and the link layer, and ``flit256_en_i`` is FLIT_MODE.FLIT256_EN. The
parameter ``Flit256Cap`` says whether the build can use the mode.
``corr_events_o`` pulses ``retrain``, ``repair``, ``degrade`` and
``train_restart`` for one cycle each.

Timing
------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Path
     - Cycles
   * - Flit taken (``take_o[0]`` and ``flit_valid_i``) to the lane output
       register
     - 0 (loaded at the end of the same cycle), its last bits one cycle later
       when the gearbox holds them
   * - Last lane word of a flit at the receive pins, on the latest lane, to
       ``flit_valid_o``
     - 2 (aligned word register, then the flit register)
   * - Deskew added on an early lane
     - 0 to 7
   * - ``tx_pattern_o`` = ``TP_SOD`` to the start-of-data word on the lanes
     - 3
   * - ``phy_up_o`` rise to the first ``take_o[0]``
     - 2
   * - Sideband frame
     - 488
   * - Training from both ends in reset to ``phy_up_o`` (measured by
       ``make test``, 40-cycle wire)
     - about 5,380 to 5,450

Verification
------------

Two unit testbenches check the PHY. Both run in the simulator and in
Verilator, on fixed seeds.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it checks
   * - ``lphy_rx``
     - A reference transmitter in the testbench, written from this page,
       drives ``jy_lphy_rx`` through a lane model with random skew of 0 to 6
       cycles and a random bit offset per lane. Sessions cover x16 and x8,
       straight, reversed and shuffled wiring, dead lanes bridged by the map,
       a reset in mid-traffic and a skew of 9 cycles that must fail the
       deskew. Every flit is checked in order, and the latency from the
       latest lane word is checked at 2 cycles or less.
   * - ``train``
     - Two ends, each ``jy_lphy_tx``, ``jy_lphy_rx`` and ``jy_train`` with a
       link-layer stand-in, run back to back through a 40-cycle lane model
       with skew, bit offsets and random reversal, and a delayed sideband.
       The steps are bring-up with the ends leaving reset apart, retrain on a
       PHY reinitialization request and on the register request, repair of a
       dead lane with a spare, degrade to x8 (dead and disabled lanes), the
       return to x16, a reset of one end alone (one ``far_fresh_o`` pulse at
       the other), failure with 11 dead lanes and recovery from FAILED. It
       checks the take lookahead and rate, that flits arrive intact and in
       order and are lost only across a retrain, the Retry.Idle filler, and
       the events.
   * - ``train_sideband``
     - The same two ends, brought up, then the sideband line from A to B is
       inverted in one frame out of three: for one bit time on each of the
       first 48 bit times of the frame in turn, starting at each cycle of the
       bit in turn, then for single cycles spread over the frame. B must take
       no frame that A did not send and lose at most two frames to each
       error, and the link must stay up without a retrain. The last 13 bit
       times of the 61-bit frame are left to ``sideband_errors``.
   * - ``sideband_errors``, ``sideband_errors_p1`` to
       ``sideband_errors_p10``
     - 80 receivers of ``jy_sideband`` in parallel, driven by the test's own
       encoder. Single errors of 2, 4, 5 and 8 cycles at every cycle from the
       stop bit before a frame to its end, over 17 message values, and every
       pair of error positions at 4 offset pairs over 4 values. No wrong
       frame may be taken, and every error-free frame must be. The sweep is
       split into eleven parts by ``+part``, so that each part finishes well
       inside the test time limit in the coverage build. Part 0
       (``sideband_errors``) checks the transmitter, the error-free and
       late-edge frames and the single errors of values 0 to 5, parts 1 and
       2 the single errors of values 6 to 11 and 12 to 16, and parts 3 to 10
       the pairs of one value at two offset pairs each. Without ``+part``
       the testbench runs every part in turn.
   * - ``lphy_rx_align_s1``, ``lphy_rx_align_s2``
     - Word alignment under a bit error in every cycle, 15 and 16 missed lock
       words, a moved bit offset, and lanes stuck at 0 or 1 or dead.
   * - ``train_limits``
     - Each time limit of `Failures`_ expires once, with TIMEOUT_STATE and the
       restart event, and FAILED starts again by itself.
   * - ``train_lane_errors_s1``, ``train_lane_errors_s2``
     - Lane judgment with a bit error in every cycle of the lane search over
       five trainings, and two stuck receive lanes judged bad and repaired.
   * - ``lphy_flit256_loopback_s1``, ``lphy_flit256_loopback_s2``
     - 256-byte flits from ``jy_lphy_tx`` through the lane model of
       ``lphy_rx`` to ``jy_lphy_rx``, at x16 and x8, with skew, bit offsets,
       reversed and shuffled wiring and dead lanes bridged by the spares.
       The testbench checks the take cadence and beat indices, every lane
       word against its own striping and scrambler, the Retry.Idle filler
       beats, every received beat and its index in order, the latency from
       the latest lane word, and data runs cut just after each beat of a
       flit.
   * - ``train_flit256_mode_s1``, ``train_flit256_mode_s2``
     - The two ends of ``train`` with the mode enabled: the mode at bring-up,
       kept over retrains, a repair, a degrade and the return to x16 and
       over a fallen enable, the 528-bit mode on a mismatch with fresh link
       layers, the 256-byte mode again, a reset of one end, and the LOCK
       rule with the far end's HELLO and LOCK frames cut. Beats are checked
       with their indices at both ends.
   * - ``train_flit256_far_incapable``
     - The mode enabled at both ends with one end unable to use it. The link
       comes up in the 528-bit mode.
   * - ``train_reset_after_init``
     - The two ends of ``train`` leave reset together, and each must pulse
       ``far_fresh_o`` once. Then each end in turn drops its fresh flag 2
       cycles after a frame starts, as INIT.Param does, and is reset for 6
       cycles 5 to 480 cycles later (six offsets in all), before a frame with
       the flag at 0 has left it. The far end must take a valid frame with the
       flag at 0 and then one at 1, and pulse ``far_fresh_o`` once, within
       five frame times plus the sideband delay of the end of the reset.
   * - ``train_fresh_sideband_errors``, ``train_fresh_sideband_errors_p1``
       to ``train_fresh_sideband_errors_p5``
     - One sideband bit error on the frames that announce a reset or a
       fall of the fresh flag, each end in turn. The flag falls 2 cycles
       after a frame starts, or in the cycle of a start, and the end is
       reset 3 to 482 cycles later (nine offsets, parts 0 to 3) or raises
       its flag again 5 to 2,000 cycles later (parts 4 and 5). One error of
       eight shapes hits one of the first five frames after a reset or the
       first four after a fall: the fresh bit for 8, 5 and 2 cycles, the
       first start bit, the first start bit with the next frame 2 cycles
       early, the stop bit, and an idle bit, which costs the next frame.
       The near end must send the flag at 0 as `Fresh link layer`_ says,
       the far end must take only frames that were sent, take the flag at
       0 and then at 1, and pulse ``far_fresh_o`` exactly once, training
       must come back after a reset, and an error may cost at most two
       frames more than the same case without it. Shortening the line by
       2 cycles for the next frame is more than synchronizer jitter can
       do, and is used only to make one error cost two frames.
   * - ``train_ll_reset_states_s1``, ``train_ll_reset_states_s2``,
       ``train_ll_reset_states_flit256``
     - Each end in turn takes a one-cycle ``phy_reinit_req_i`` and raises
       its fresh flag, as LL_Reset does, in RESET, at a random offset in
       HELLO, LOCK, REPORT, MAP, DESKEW and DESKEWED, in the last cycle of
       each of these states, in ACTIVE and in FAILED (30 cases a test). The
       end must be in HELLO with ``phy_up_o`` low in the next cycle, a far
       end past LOCK must pass through HELLO, each end must pulse
       ``far_fresh_o`` once before the last rise of ``phy_up_o`` at either
       end, and the request may count as a retrain only in ACTIVE. In the
       ``flit256`` part the mode enable changes before each case and both
       ends must agree on the mode afterwards.

Every test of ``train`` checks the capable and enabled bits of each HELLO and
LOCK frame taken.
