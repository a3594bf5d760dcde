.. _ide-crypto:

AES and GHASH units
===================

Link encryption uses two generic datapath units. ``jy_aes`` encrypts four
128-bit blocks a cycle with AES-256 and produces the keystream and the tag
masks. ``jy_ghash`` hashes four 128-bit blocks a cycle with GHASH and forms the
truncated tag of an epoch. Neither holds a key. Round keys, the hash key ``H``
and its powers come in on ports from the key unit, and the caller supplies
every block, the length block included. The units are not yet instantiated in
``jy_c2c``. Until they are, ``make lint`` and ``make elab`` check them as tops
of their own.

Both units follow the byte order of FIPS-197 and SP 800-38D. A block is a byte
string whose first byte sits in bits 127:120, so a value written as hex in
those documents is the 128-bit vector with the same digits.

AES-256 pipeline
----------------

``jy_aes`` adds round key 0 at its input and applies one round per pipeline
stage, rounds 1 to 14, the last without MixColumns. A group of ``Blocks``
blocks enters with ``valid_i`` and leaves with ``valid_o`` exactly 15 cycles
later, together with the ``tag_i`` bits it entered with. The caller uses the
tag to match blocks, for example with a counter index. The pipeline never
stalls, so the caller must reserve room for every group it starts, with
credits for the blocks in flight.

.. list-table:: ``jy_aes`` ports
   :header-rows: 1
   :widths: 22 12 20 46

   * - Port
     - Direction
     - Width
     - Function
   * - ``clk_i``, ``rst_ni``
     - in
     - 1
     - Clock and active-low asynchronous reset of the valid bits.
   * - ``clear_i``
     - in
     - 1
     - Drops every group in flight and any group offered in the same cycle.
   * - ``round_keys_i``
     - in
     - 15 x 128
     - Round keys of AES-256, entry ``i`` for round ``i`` (FIPS-197 section
       5.2, words ``4i`` to ``4i+3`` with word ``4i`` in bits 127:96).
   * - ``valid_i``
     - in
     - 1
     - A group enters.
   * - ``tag_i``
     - in
     - ``TagWidth``
     - Sideband bits carried beside the group.
   * - ``block_i``
     - in
     - ``Blocks`` x 128
     - Plaintext blocks, for the keystream the counter blocks.
   * - ``valid_o``, ``tag_o``
     - out
     - 1, ``TagWidth``
     - The group leaves 15 cycles after it entered, with its tag.
   * - ``block_o``
     - out
     - ``Blocks`` x 128
     - Ciphertext, block ``b`` from ``block_i[b]``.

``Blocks`` defaults to 4 and ``TagWidth`` to 8. The data registers have no
reset and load in every cycle. Only the valid bits are reset, so a group offered
in the first cycle after reset is taken, and nothing leaves that did not enter
after reset.

Round keys
~~~~~~~~~~

Each stage reads its own round key from ``round_keys_i`` while the group passes
it. The round keys must therefore stay unchanged from the cycle a group enters
until it leaves the last round stage, 14 cycles later. The ``keys_stable_a``
assertion checks this rule. To switch keys, the caller stops offering groups,
waits until the last group of the old key has left (or clears the pipeline),
and then changes the keys. The first group of the new key can enter in the
cycle the new keys appear.

A key select carried with every group would let groups of two keys share the
pipeline. It needs both slots' schedules expanded at once (3,840 bits instead
of 1,920) and a two-way select in front of every round's key addition. The key
switch already leaves a gap of IDE.Idle flits in which the receiver loads its
new key and refills its keystream, and the 15-cycle drain fits in that gap, so
the unit takes a single set of round keys.

S-box
~~~~~

The S-box inverts its byte in the composite field GF((2^4)^2), with
``y^2 = y + 0xc`` over GF(2^4) reduced by ``x^4 + x + 1``. Two 8 x 8 bit
matrices map into that field and back, and the second also holds the affine
step. Both forms of the S-box were synthesized in the full pipeline at the slow
corner, and the composite form was kept because it halves the cell count and
still leaves the round stage more than 300 ps of slack.

.. list-table:: ``jy_aes`` at the ASAP7 slow corner, 2500 ps clock
   :header-rows: 1
   :widths: 34 22 22 22

   * - S-box form
     - Cells
     - Area (um^2)
     - Worst slack (ps)
   * - Composite field (kept)
     - 165,802
     - 22,186.2
     - 385.8
   * - 256-entry table
     - 333,527
     - 34,098.1
     - 656.3

The figures come from ``make synth TOP=jy_aes BUILD_DIR=build/unit_aes``
(``results.rpt``), with the clock and the port budgets of ``syn/jy_c2c.sdc``
and the 10 % derate of ``SYNTH_DERATE``. Every worst path runs from one round register to the next.
The table form was synthesized the same way from the package with a
256-entry table in place of the composite function.

GHASH accumulator
-----------------

``jy_ghash`` folds up to ``Blocks`` blocks a cycle into the running hash
``Y``. With a group of ``n`` blocks ``b0`` to ``b(n-1)`` the new hash is

::

   Y' = (Y ^ b0) . H^n  ^  b1 . H^(n-1)  ^  ...  ^  b(n-1) . H

so a full group of four uses ``H^4`` to ``H^1``, and a shorter group (such as
the last of an epoch) uses ``H^n`` to ``H^1``. Multiplication is in GF(2^128)
as SP 800-38D section 6.3 defines it: bit 127 of a block (the leftmost) is the
coefficient of ``x^0``, and products are reduced by ``x^128 + x^7 + x^2 + x +
1``. A group with ``start_i`` takes ``Y`` as zero, which opens an epoch. A group
with ``last_i`` closes it, and its last block must be the length block. Four
cycles after the last group entered, ``mac_valid_o`` is asserted for one cycle,
``hash_o`` holds the epoch's GHASH and ``mac_o`` holds its leftmost 96 bits
XORed with ``mask_i``, which is the GCM truncation to 96 bits. ``hash_o`` and
``mac_o`` hold their values until the next epoch closes.

.. list-table:: ``jy_ghash`` ports
   :header-rows: 1
   :widths: 22 12 20 46

   * - Port
     - Direction
     - Width
     - Function
   * - ``clk_i``, ``rst_ni``
     - in
     - 1
     - Clock and active-low asynchronous reset of the control and the hash.
   * - ``clear_i``
     - in
     - 1
     - Drops every group in flight, any group offered in the same cycle and
       any tag not yet given out. The next group must have ``start_i``.
   * - ``h_powers_i``
     - in
     - ``Blocks`` x 128
     - ``H``, ``H^2``, ``H^3`` and ``H^4``, entry ``k`` holding ``H^(k+1)``.
       They are sampled with each group, so they can change between any two
       groups.
   * - ``valid_i``
     - in
     - 1
     - A group enters.
   * - ``start_i``, ``last_i``
     - in
     - 1
     - The group opens or closes an epoch. One group may do both.
   * - ``count_i``
     - in
     - 3
     - Blocks in the group, 1 to ``Blocks``.
   * - ``block_i``
     - in
     - ``Blocks`` x 128
     - Blocks in stream order from entry 0. Entries at ``count_i`` and above
       are ignored.
   * - ``mask_i``
     - in
     - 96
     - Leftmost 96 bits of the tag mask, sampled with the last group.
   * - ``mac_valid_o``
     - out
     - 1
     - An epoch has closed.
   * - ``mac_o``
     - out
     - 96
     - Tag of the epoch.
   * - ``hash_o``
     - out
     - 128
     - GHASH of the epoch before the mask.

``Blocks`` defaults to 4 and must be a power of two of at least 2.

Pipeline and the loop
~~~~~~~~~~~~~~~~~~~~~

.. list-table:: ``jy_ghash`` stages
   :header-rows: 1
   :widths: 18 82

   * - Stage
     - Work
   * - Input
     - Registers the group, its flags, the mask and the hash key powers.
   * - Product
     - Selects ``H^n`` for the first block and multiplies blocks 1 to
       ``n-1`` by their powers, XORing those products into one side term.
   * - Hash
     - ``Y <= ((start ? 0 : Y) ^ b0) . H^n ^ side``, the only loop of the
       unit.
   * - Tag
     - ``mac_o`` and ``hash_o`` from the closed hash.

Only the first block's product depends on ``Y``, so the loop is one XOR, one
GF(2^128) multiply and one XOR. The multiply XORs shifted copies of one operand
and then folds the high half of the product back twice. Synthesized alone at the slow
corner, the loop met the 2500 ps clock in one cycle, so the unit needs no
second, interleaved accumulator.

.. list-table:: ``jy_ghash`` at the ASAP7 slow corner, 2500 ps clock
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Value
   * - Cells / registers
     - 125,383 / 2,059
   * - Area (um^2)
     - 14,817.8
   * - Worst slack, any path (product stage)
     - 440.6 ps
   * - Worst slack into the hash register (the loop)
     - 776.7 ps

The figures come from ``make synth TOP=jy_ghash BUILD_DIR=build/unit_ghash``
(``results.rpt``). The loop's slack comes from the same synthesis with one more
report of the paths that end at the hash register.

Verification
------------

The testbench ``dv/unit/crypto/tb_crypto.sv`` drives both units and checks
every output group and every tag against the C reference
``dv/model/jy_crypto.c``. The reference calls the system's crypto library
(libcrypto, from the Debian package ``libssl-dev``) for AES-256-ECB and
AES-256-GCM, and holds a plain GHASH written from SP 800-38D, Algorithm 1, and
the key expansion of FIPS-197 section 5.2. Tests link the library through the
``l:crypto`` word of ``dv/tests/tests.txt``.

.. list-table:: Checks of ``crypto_s1`` and ``crypto_s2``
   :header-rows: 1
   :widths: 36 64

   * - Check
     - What is compared
   * - Reference against the library
     - The plain GHASH, with the library's block function for ``H`` and the
       mask, against the library's AES-256-GCM tag, in 40 random cases.
   * - FIPS-197, Appendix C.3
     - ``jy_aes`` output for the AES-256 example.
   * - "The Galois/Counter Mode of Operation (GCM)", Appendix B, test cases 13
       to 18
     - ``H`` from ``jy_aes``, ciphertext from its keystream, the GHASH value
       from ``jy_ghash`` (which also hashes the IV of cases 17 and 18) and the
       leftmost 96 bits of the tag.
   * - Random AES
     - 40 bursts of up to 60 groups under random keys, at full rate and with
       gaps, some cleared in flight. Every group is checked against the
       library, with its tag and its 15-cycle latency.
   * - Random GHASH
     - 120 epochs of up to 40 random blocks under random ``H``, in groups of
       1 to 4 blocks, some cleared in flight. Every tag and hash is checked
       against the plain GHASH, with its 4-cycle latency.
   * - Random GCM
     - 12 cases with random key, IV (96 bits or 1 to 40 bytes), additional
       data and plaintext through both units, against the library's
       AES-256-GCM ciphertext and tag.
   * - Reset
     - A reset of both units in traffic, after which nothing leaves, and a
       group offered in the first cycle after reset.

Run alone with ``make coverage TESTS=crypto``, the two tests reach every line
and branch point of ``jy_aes.sv``, ``jy_ghash.sv`` and ``jy_crypto_pkg.sv``. The
three mutant rows of each unit in ``dv/mutants/mutants.tsv`` are all killed by
``crypto_s1`` (``make mutants``).
