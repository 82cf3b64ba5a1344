Igil-PUF design
===============

This guide describes how the block is built inside. The behaviour at the ports is
specified in the interface specification, and this guide does not repeat it.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Unit
     - Module
     - Job
   * - Register front end
     - ``igp_regs``
     - APB4 registers, command and result queues, interrupts, the command
       dispatcher
   * - Alert and power controller
     - ``igp_alert_pwr``
     - One-hot check collection, sticky alerts, zeroize flag, clock-gate enables
   * - PUF sequencer
     - ``igp_puf_seq``
     - Power handshake per domain, settle, dwell and off counters, SRAM readout
       with complement writes, RO measurements, readout into two shares, health
       tests
   * - Enrollment engine
     - ``igp_enroll``
     - One-counts in the work RAM, majority and class, record rows in place
   * - Encoder
     - ``igp_encoder``
     - RS(47,39) and level-2 encoders, RM(1,6) blocks, masked two-pass feed, response
       rebuild
   * - Helper-data manager
     - ``igp_helper``
     - Record header, AHB-Lite bursts, digest stream, tag write and check
   * - RM soft decoder
     - ``igp_rm_dec``
     - Weighted 64-point FHT at 24 cycles per block for level 1, correlation with
       the level-1 symbol at 4 cycles per block for level 2
   * - GMD sequencer
     - ``igp_gmd``
     - Ranking, syndromes and five trials through ``igp_rs_dec`` at each level,
       selection, both decoded words
   * - Decoder pair
     - ``igp_dec_pair``
     - Two copies of the RM decoder and of the GMD sequencer in delayed
       lockstep, the feed index checks, the comparator and the lockstep flag
   * - Keccak unit
     - ``igp_keccak``
     - Keccak-f[1600] in two shares at one round per six cycles, SHA3-256,
       SHAKE256, HMAC-SHA3-256, output port for the attestation hashes
   * - Key vault
     - ``igp_vault``
     - Root key, eight slots, derive message, root stream, sideload ports,
       zeroize clear
   * - Work RAM
     - ``igp_wram``
     - 256 x 64 single-port macro wrapper, client mux, wipe
   * - Entropy port
     - ``igp_entropy``
     - Entropy client mux and the share mask generator

Every unit runs on its own gated clock from ``igp_cg``. Each unit reports
``o_busy`` from its registers, and the top level adds the unit's start, clear or
request inputs as wake terms, so a unit's clock runs in the cycle it is started and
for as long as it has work. The PUF sequencer also requests its clock while a
synchronized power acknowledge is high and while its off-time runs, and its two
acknowledge synchronizers run on the ungated clock (see PUF sequencer). The vault's
``o_busy`` also covers its sideload ports and keeps its clock running for them, while
the dispatcher reads the busy flag of the vault's control state alone (see Zeroize).
Every enable is forced on while reset is asserted and while a zeroize runs.

The top level registers ``i_rst_n`` on the ungated clock before any unit sees it. The
register is built from the flop wrapper in thirteen copies (``unit_rst_n``), one for
each unit and one that gates the port outputs, so that no copy drives more than one
unit's reset tree and synthesis keeps every copy. Each copy drives its unit's
``i_rst_n``, so the port's input delay never meets a reset tree. The ports copy holds
the handshakes, power requests, sideload outputs, interrupt and alerts low in the
cycle after the port reset is first sampled, in which the units have not been reset
yet. The register front end gates its own APB outputs with its reset in the same way.

Unit protocols
--------------

Start and done
~~~~~~~~~~~~~~

The dispatcher starts a unit with a one-cycle ``i_start`` pulse and holds the
operation select (``i_op``, ``i_mode``) stable until the unit's one-cycle
``o_done``. A unit reports its status with ``o_done``. A one-cycle ``i_clear`` pulse
returns a unit to idle and zeroes every datapath register, so a unit holds no
secret once cleared. The dispatcher pulses ``i_clear`` to every datapath unit at
the end of each enroll and reconstruct and at the start of a zeroize. It also
pulses it to the units that hold the response as soon as the KDF has it (see
Response wipe).

Work RAM
~~~~~~~~

A client raises ``o_ram_req`` with ``o_ram_we``, address, data and bit mask and
holds them until ``i_ram_gnt``. A granted read returns its row on ``i_ram_rdata`` in
the cycle after the grant. The mux grants one client per cycle by fixed priority
(PUF sequencer, enrollment engine, encoder, helper manager), and grants nothing
while a wipe runs. A wipe writes zeros to all 256 rows, one per cycle. It starts by
itself when reset ends and on request. A ranged wipe writes zeros to the rows from
``i_range_first`` to ``i_range_last``, one per cycle, and then reads its last row
back so that the read data register holds zeros. A full wipe request takes over
from a ranged wipe.

Lane stream
~~~~~~~~~~~

Clients feed the Keccak unit one 64-bit lane per transfer. A lane moves in a cycle
with ``o_lane_valid`` and ``i_lane_ready`` both high, and ``o_lane_last`` marks the
last lane of a message. The dispatcher selects the client (``o_kc_client``) and the
mode before it starts the Keccak unit. Lane A and lane B are the two shares of the
lane and enter the two state shares. The helper manager's record stream is public
and drives lane A only, with lane B zero.

The vault also streams the root key alone, for the attestation derivations. A
one-cycle ``i_root_stream`` pulse, given only with the vault idle and a valid root,
starts it. The vault then sends the root key's four lanes in both shares, each
refreshed like a parent key lane of a derive, with ``o_lane_last`` low, zeroes its
lane register and pulses ``o_root_stream_done``. It changes no slot and no root
state. Its lane register loads only in cycles in which the generator steps, so you
start the Keccak unit no later than the root stream. With both started in cycle S and
the Keccak unit taking every lane at once, the lanes move in cycles S + 2 to S + 5
and the done comes in cycle S + 6. The dispatcher then hands the lane port to the
public-key engine, which sends the rest of the message.

RM feed
~~~~~~~

The encoder hands one block at a time to the decoder pair: the 64 masked bits
``o_feed_y``, their 128 class bits ``o_feed_cls`` and the feed index
``o_feed_index``, held with ``o_feed_valid`` until ``i_feed_ready``. A block moves in
a cycle in which both are high. A reconstruct feeds the 47 blocks twice, for level 1
and then for level 2, and the index is 47 x pass + block (0 to 93). It names the
block whose rows the feed register holds. Each copy of the decoder counts the
transfers it accepts after a clear and flags any transfer whose index is not its
count. The count runs on across the pass boundary, so the first level-2 block
carries index 47. The encoder holds the level-2 blocks back until the pair reports
the end of level 1 on ``i_level_done``. In the rebuild the encoder raises
``o_cand_read`` in each cycle in which it takes ``i_cand_symbol`` and ``i_cand_bit``
for a lane.

Entropy
~~~~~~~

The encoder and the enrollment engine request entropy words with the port's own
handshake (request held until an acknowledge with data), and ``igp_entropy``
forwards one request at a time to the port. It registers each port word and hands
it to the client in the next cycle, with the port request low in that cycle, so the
port data never runs straight into the codeword registers. The mask generator draws
its two seed words when the dispatcher asks, and then gives a fresh 32-bit mask word
each time the PUF sequencer advances it. Its output is registered and sums the two
state halves byte by byte.

APB registers
~~~~~~~~~~~~~

The register front end decodes the APB address in the setup phase, which APB gives
one cycle ahead of the access phase. At every clock edge it registers a one-hot
select of the 64 words from ``0x000`` to ``0x0fc`` (``word_sel_r``) and the refusal
of an unmapped word, an unprivileged access or a partial write to ``CMD`` or
``ZEROIZE`` (``refused_r``). In the first access cycle the read mux is an AND-OR tree
under the select, and its result is loaded into ``prdata_r``. In the ready cycle the
same select drives the write enables. The input delay of the address, strobes and
protection therefore ends at the decode registers and reaches neither the read mux
nor the write enables. The write data checks (the opcode of a push and the gate
field of ``RO_CTRL``) still read ``i_pwdata`` in the first access cycle, because they
feed only the error flag.

The decode registers have no reset and load in every cycle. A setup phase can fall in
the last cycle of the internal reset, and the decode must be loaded there, or the
access that follows could not keep its three cycles. APB holds the address,
direction, strobes and protection from the setup phase until ready, so the registered
decode always belongs to the transfer on the port. An assertion checks that every
access cycle carries the same transfer as the cycle before it, and a second one that
the registered decode equals the decode of the port. The timing at the ports is that
given in the Igil-PUF interface specification, section APB4.

Work RAM map
------------

The work RAM has 256 rows of 64 bits. A reconstruct and an enroll use it as
follows.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Phase
     - Rows
     - Content
   * - Reconstruct
     - 0 to 147
     - Helper record
   * - Reconstruct
     - 148 to 194
     - Response share A, PUF words 2b and 2b + 1 of block b in row 148 + b (low,
       high)
   * - Reconstruct
     - 195 to 241
     - Response share B, same order
   * - Enroll
     - 21 to 255
     - One-counts as five bit planes. Block b's count rows are 21 + 5b to
       25 + 5b. Row 21 + 5b + p holds plane p of PUF words 2b (low half) and
       2b + 1 (high half)
   * - Enroll
     - 0 to 147
     - Record, written in place as the count rows are consumed

Block b's three record rows (4 + 3b to 6 + 3b) are written only after its five
count rows are read. Row 6 + 3b is always below the next unread count row
26 + 5b, so the record can be built in place. The enrollment engine asserts this
on every record write. The header, tag and the three pad rows (145 to 147) are
written after the last block, when no count row is left.

Command sequences
-----------------

The dispatcher in ``igp_regs`` runs one command at a time. A failing step ends the
command with its status. It is built in two modules. ``igp_dispatch`` holds the
duplicated one-hot state register, the command context, the zeroize and the posting,
and ``igp_dispatch_seq`` computes the enroll, reconstruct and derive steps and
registers every unit start. After an enroll or reconstruct the dispatcher clears every
unit and wipes the work RAM before the next command starts.

A step ends when the done pulses it waits for have all arrived, or at once when a
failure that it watches is reported. ``igp_dispatch`` decodes these terms from the next
state and registers them beside the state in ``u_step``, so the sequencer ends a step
from flops and done pulses alone, and the state decode stays off the path into the state
register. The unit starts of the next step are decoded from the state. Every step still
ends in the cycle of its last done or its failure. A step register that differs from the
decode of the state raises the state mismatch, as a differing state copy does.

.. list-table:: Step register (``u_regs.u_dispatch.u_step``)
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Content
   * - ``need``
     - The done pulses that end the step
   * - ``ends_on_done``
     - Low in the tag check step (``S_R_CHECK``) and outside the steps, where no done
       ends a step
   * - ``puf_fail_posts``
     - A failed readout posts (``S_E_READ``, ``S_R_READ``)
   * - ``hlp_fail_posts``
     - A failed helper operation posts (``S_E_HEADER``, ``S_E_DIGEST``, ``S_E_TAG``,
       ``S_E_STORE``, ``S_R_FETCH``)
   * - ``check_posts``
     - A derive check other than ``OK`` posts (``S_D_CHECK``)

Enroll:

1. Encoder ``ENC_DRAW``: nine message words, both levels encoded, codeword c kept
   in the encoder.
2. Mask generator seed (two words), then keystream generator seed (six words).
3. Sixteen readouts. For each, the enrollment engine is started in accumulate
   mode (``i_first`` on the first readout) and the PUF sequencer in stream mode.
   Both must finish. A power or health failure ends the command.
4. Keccak ``KM_KDF`` with the enrollment engine as client, key destination none,
   and the enrollment engine in majority mode. For block b the engine reads the five
   count rows, draws the two tie words, forms r and the classes, reads
   RM(a_b, s_b) from the encoder, writes the three record rows and streams one lane
   of r to the Keccak unit. K_tag stays in the Keccak unit. When the engine is done,
   the response clear and the wipe of rows 148 to 255 follow.
5. Helper ``HLP_HEADER``, then ``HLP_DIGEST`` with Keccak ``KM_DIGEST``.
6. Keccak ``KM_HMAC``, then helper ``HLP_TAG_WRITE`` and ``HLP_STORE``.

An RO enroll replaces steps 3 and 4. One readout runs with the enrollment engine in
its RO accumulate pass (``i_first`` set, ``i_ro`` from ``RO_CTRL.source``). The
engine writes each majority word unmasked into its half of the block's offset row,
with the work RAM's bit mask, and its 64 class bits into the class row. The RO front
end has drawn the tie words during the readout. The majority pass in RO mode then
reads the offset row of each block, writes back the row XOR RM(a_b, s_b) and
streams r to the Keccak unit, with no tie word and no class row. The count rows are
not used. The majority pass control sits in ``igp_enroll_majority`` for both
sources.

The helper manager writes and expects the header of the source selected by
``RO_CTRL.source``, so a record of the other source fails its fetch with
``UNIT_HEADER``.

Reconstruct:

1. Vault root clear, encoder ``ENC_DRAW`` (mask codeword c_m), mask seed, keystream
   seed.
2. PUF sequencer in store mode: shares A and B into rows 148 to 241.
3. Helper ``HLP_FETCH``: the record into rows 0 to 147, header checked.
4. Timed window, level-1 pass (``S_R_PASS1``): GMD start, encoder ``ENC_FEED`` and
   helper ``HLP_DIGEST`` with Keccak ``KM_DIGEST``, all in one cycle. The encoder
   feeds the 47 level-1 blocks. The feed has priority on the work RAM, and the digest
   reads in the cycles the feed leaves free. The step ends on the pair's pass pulse,
   one cycle after feed index 46 moves.
5. Level-1 GMD (``S_R_GMD1``): the RM decoder finishes block 46 and the GMD sequencer
   runs its five level-1 trials. The digest's nine blocks end here. The step ends when
   the pair's level-1 done, the helper's done and the Keccak done have all come.
6. Level-2 pass (``S_R_PASS2``): the encoder has seen the level-1 done and feeds the
   47 level-2 blocks by itself, five cycles apart. The step ends on the encoder's done.
7. Level-2 GMD (``S_R_GMD2``): the last correlation and the five level-2 trials. The
   step ends on the GMD done, which also records a failure for ``ERR_DECODE``.
8. KDF (``S_R_KDF``): Keccak ``KM_KDF`` with the encoder as client and key
   destination root, encoder ``ENC_REBUILD``. The encoder re-encodes both decoded
   words and sends RM(decoded) XOR h as lane A and RM(c_m) as lane B, 47 lanes that
   with the root label fill three SHAKE256 blocks, so the padding takes a fourth. The
   vault holds K_root as pending. When the encoder is done, the response clear and
   the wipe of rows 148 to 241 follow.
9. HMAC (``S_R_HMAC``): Keccak ``KM_HMAC``, four permutations.
10. Tag check (``S_R_CHECK``): helper ``HLP_TAG_CHECK``, then at the end count promote
    the root on a pass and a match, otherwise clear it, and post ``OK``,
    ``ERR_DECODE`` or ``ERR_TAG``.

The decode steps start no unit, since the encoder and the GMD sequencer move from one
level to the next on their own. The steps exist so that the window check can place
each level's end at its own count. Every step takes a fixed number of cycles whatever
the data, so the window is constant.

Derive: the dispatcher checks the request against the vault (``o_derive_check``),
then starts Keccak ``KM_DERIVE`` with the vault as client and key destination slot,
and starts the vault, which streams the parent key, the label and the policy lane.
The vault writes the slot when the key arrives.

Attest commands
~~~~~~~~~~~~~~~

MEASURE, ATTEST_KEY and ATTEST_SIGN run in ``igp_dispatch_attest`` (instance
``u_regs.u_dispatch.u_attest``), beside the sequencer of the other commands. Their
states share the duplicated state register, and their step decode is registered in
``u_step`` like every other step. The decode's ``attest`` flag enables the one of the two
sequencers that owns the state, and it selects that sequencer's Keccak mode and client.

The dispatcher checks the command in the cycle it pops it. A MEASURE after LOCK posts
``ERR_LOCKED``, and an ATTEST_KEY or ATTEST_SIGN without a valid root posts
``ERR_NO_ROOT``. Neither draws a word or starts a unit. LOCK refuses neither attest
command. The pop of an ATTEST_KEY or ATTEST_SIGN also clears ``ATTEST_OUT``, so it reads
zero from the command's first cycle, whatever the outcome.

Every command then seeds the keystream generator once and runs all of its Keccak
operations in that one session, with no unit clear between them. Each step ends on the
dones in the table below.

.. list-table:: Attest steps
   :header-rows: 1
   :widths: 20 50 30

   * - State
     - Starts at its entry
     - Ends on
   * - ``S_A_KSEED``
     - Keystream seed, six words
     - Seed done
   * - ``S_A_DRAW``
     - Engine ``PKA_DRAW``, 12 or 36 words
     - Engine done
   * - ``S_A_D1_ROOT``, ``S_A_D2_ROOT``, ``S_A_K1_ROOT``, ``S_A_K2_ROOT``
     - Keccak ``KM_XOF`` with the vault as client, the vault's root stream and engine
       ``PKA_HASH`` (``PH_D1``, ``PH_D2``, ``PH_K1``, ``PH_K2``), in one cycle
     - Root stream done
   * - ``S_A_D1_TAIL``, ``S_A_D2_TAIL``, ``S_A_K1_TAIL``, ``S_A_K2_TAIL``
     - The Keccak client moves to the engine, which streams its tail lanes
     - Keccak done and engine done
   * - ``S_A_E``
     - Keccak ``KM_HASH`` with the engine as client, engine ``PKA_HASH`` (``PH_E``)
     - Keccak done and engine done
   * - ``S_A_MEASURE``
     - Keccak ``KM_HASH`` with the engine as client, engine ``PKA_HASH``
       (``PH_MEASURE``)
     - Keccak done and engine done
   * - ``S_A_RUN``
     - Engine ``PKA_RUN``, and the generator clear
     - Engine done
   * - ``S_A_WIPE``
     - Ranged wipe of rows 0 to 255
     - The wipe's read-back cycle (``o_range_done`` of the work RAM)

ATTEST_KEY runs ``S_A_KSEED``, ``S_A_DRAW``, the D1 and D2 steps, ``S_A_RUN`` and
``S_A_WIPE``. ATTEST_SIGN adds ``S_A_E`` and the K1 and K2 steps after D2. MEASURE runs
``S_A_KSEED`` and ``S_A_MEASURE`` and then posts, since the engine's hash uses no work RAM
row. The vault's lane ready is gated by the Keccak client, so the engine, started with
the root stream, holds its first tail lane until the client moves to it. The vault is
idle in the cycle of its root stream done, so the top level adds that done to the
vault's wake term. Without it the vault's clock stops with the done flop still set, and
the next root step would end at once on the stale pulse. The generator
clear (``o_ks_clear``) comes in the cycle after the last Keccak operation's step ends,
after the Keccak unit's last busy cycle. A derive clears the generator in its post as
before. Every step ends on done pulses of units whose timing depends on no data, so the
cycle count from the engine's last entropy word to the post is one constant per opcode.

The result is decided from the engine's status, taken with the done of ``PKA_RUN``, and
from its check codes, which the engine holds until its clear:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Engine status and codes
     - Result
   * - ``UNIT_OK``, every code ``CODE_GOOD``
     - ``OK``
   * - ``UNIT_RETRY`` in an ATTEST_SIGN, every code ``CODE_GOOD``
     - ``ERR_RETRY``
   * - Any code not ``CODE_GOOD``, ``UNIT_RETRY`` in an ATTEST_KEY, or any other status
     - ``ERR_FAULT``

The codes are checked again when the wipe ends, so a code that turns bad during the wipe
still gives ``ERR_FAULT``. An ``ERR_FAULT`` sets the fatal cause ``fault`` as every
``ERR_FAULT`` does. A MEASURE always posts ``OK`` once its hash is done.

In the posting cycle of an ``OK`` ATTEST_KEY or ATTEST_SIGN the register file loads
``ATTEST_OUT`` from the engine's output register, and only if every code is still good
in that cycle. A MEASURE loads M in its posting cycle from the pending register, which
collects the engine's four result lanes in lane order. The post of every attest command
that ran is followed by one cycle in ``S_CLEAN`` with the unit clear, which clears the
engine and its output register. A zeroize clears ``ATTEST_OUT`` and the pending
register while it runs and keeps M, which only reset clears.

.. list-table:: Attest registers
   :header-rows: 1
   :widths: 38 62

   * - Register
     - Content
   * - ``u_regs.measure_r``
     - M, 256 bits, ``MEASURE`` word i in bits 32i + 31 to 32i
   * - ``u_regs.measure_pending_r``
     - The MEASURE result lanes, lane j in bits 64j + 63 to 64j once all four are in
   * - ``u_regs.attest_out_r``
     - ``ATTEST_OUT``, the engine's ``o_out`` as loaded. Word w is bits 511 - 32w to
       480 - 32w
   * - ``u_regs.u_dispatch.u_attest.pka_step_r``, ``pka_hash_r``
     - The engine's step and hash select, held from its start to its next start
   * - ``u_regs.u_dispatch.u_attest.kc_client_r``
     - The attest steps' Keccak client, ``KC_VAULT`` for the root lanes and ``KC_PKA``
       after them

Window check
~~~~~~~~~~~~

The dispatcher counts the cycles of the window in ``igp_window_check`` (instance
``u_regs.u_dispatch.u_seq.u_window``). The count is 0 in the cycle in which the
dispatcher leaves ``S_R_FETCH`` for ``S_R_PASS1`` and 1 in the first cycle of the
level-1 pass. That cycle comes three cycles after the record's last beat on the AHB
port, and ``RESULT`` shows the result two cycles after the end count (one cycle in
``S_POST``, one in the result queue). The end count is therefore ``WINDOW_CYCLES`` - 5.

Each stage ends at a fixed count in a working block. The counts are derived from
``WINDOW_CYCLES`` (3,468) backwards, by the stage lengths that the working units take,
which are localparams of ``igp_window_check``. The lengths were measured in a
simulation of the whole block, and the first stage takes what is left, so a change of
any unit's timing needs a new measurement and a new ``WINDOW_CYCLES``.

.. list-table::
   :header-rows: 1
   :widths: 28 32 18 22

   * - Stage
     - Ends when
     - End count
     - Length from the previous end
   * - Level-1 pass (``S_R_PASS1``)
     - Pass pulse, one cycle after feed index 46 moves
     - 1,113
     - 1,113
   * - Level-1 GMD (``S_R_GMD1``)
     - Level-1 done, the last of it and the digest's helper and Keccak dones (1,335
       and 1,480)
     - 1,561
     - 448
   * - Level-2 pass (``S_R_PASS2``)
     - Encoder done, one cycle after feed index 93 moves
     - 1,793
     - 232
   * - Level-2 GMD (``S_R_GMD2``)
     - GMD done
     - 2,200
     - 407
   * - KDF and rebuild (``S_R_KDF``)
     - Keccak done, the rebuild's done at 2,539 before it
     - 2,832
     - 632
   * - HMAC (``S_R_HMAC``)
     - Keccak done
     - 3,455
     - 623
   * - Tag check (``S_R_CHECK``)
     - Helper done
     - 3,463 (end count)
     - 8

The rebuild's scheduled end, 293 cycles before the KDF's end, is the count at which
the response clear comes if the encoder's done has not come first (see Response wipe).

A stage ends in the cycle in which its last done arrives. If that count is not the
stage's own, the schedule code is set to ``CODE_BAD``. A stage that ends early or late
moves the later stages with it, so they end off their counts as well. The tag check
never posts by itself: the dispatcher posts in the cycle in which the count reaches the
end count, from whatever window state it is in. The schedule code is also set bad in that
cycle unless the helper's tag check done arrives in it. A unit whose done never comes
therefore holds its stage until the end count, and the clear of the clean step that
follows the post returns it to idle.

At the end count the result is decided as follows, in this order:

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Condition
     - Result
     - Root key
   * - The schedule code or the window fault code, as updated in this cycle, is not
       ``CODE_GOOD``, the tag code holds neither ``CODE_GOOD`` nor ``CODE_BAD``, or the
       lockstep error or the keystream check flag is high
     - ``ERR_FAULT``
     - Cleared
   * - The GMD done reported a failure, so no level-2 trial passed
     - ``ERR_DECODE``
     - Cleared
   * - The tag code is ``CODE_BAD``
     - ``ERR_TAG``
     - Cleared
   * - Otherwise
     - ``OK``
     - Promoted

Every post at the end count starts no further unit and sets the key destination to
none in the same cycle, so a Keccak unit that is still in the KDF loads no key.

.. list-table:: Window check registers
   :header-rows: 1
   :widths: 40 60

   * - Register
     - Content
   * - ``u_window.count_r``
     - Window count, 0 outside the window
   * - ``u_window.u_schedule_code.state_r``
     - Schedule code, ``CODE_GOOD`` from the opening, ``CODE_BAD`` once a stage ends off
       its count
   * - ``u_window.u_fault_code.state_r``
     - Window fault code, ``CODE_GOOD`` from the opening, ``CODE_BAD`` once the helper
       reports a status other than ``UNIT_OK`` inside the window
   * - ``u_helper.u_match.state_r``
     - Tag code, ``{differ, equal}``. ``CODE_BAD`` from reset, clear and every helper
       start until the last tag row has been compared
   * - ``u_helper.tag_equal_r``, ``u_helper.tag_differ_r``
     - The two tag compares, accumulated row by row

``o_lockstep_defer`` is high while the dispatcher is in any of the seven window states,
``S_R_PASS1`` to ``S_R_CHECK``. It is low in the cycle that leaves ``S_R_FETCH`` and in
``S_POST``. A lockstep error that is still high in ``S_POST`` sets
``ALERT_CAUSE.lockstep`` one cycle after the post, together with
``ALERT_CAUSE.fault``. The keystream check flag is deferred in the same way and sets
``ALERT_CAUSE.keystream``. ``igp_regs`` ORs the two flags into the dispatcher's
``i_window_err``, which reaches the window check as its one hardware fault input.

The PUF sequencer loads its status flop (``u_puf_seq.u_status.state_r``) in the cycle
in which it enters ``C_DONE``. A failed power-up sets the power failure flag only in
that cycle, so the status is taken from the failure event itself.

Result codes
~~~~~~~~~~~~

The dispatcher turns each unit's status into a result code with a map of its own
for each unit. A status outside the unit's own set can only come from a hardware
fault, so it posts ``ERR_FAULT`` and never counts as success.

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Source
     - Codes passed on
     - Any other code
   * - PUF sequencer
     - ``UNIT_OK``, ``UNIT_POWER``, ``UNIT_HEALTH`` give ``OK``, ``ERR_POWER``,
       ``ERR_HEALTH``
     - ``ERR_FAULT``
   * - Helper-data manager
     - ``UNIT_OK``, ``UNIT_BUS``, ``UNIT_HEADER`` give ``OK``, ``ERR_BUS``,
       ``ERR_HEADER``
     - ``ERR_FAULT``
   * - Vault derive check
     - ``OK``, ``ERR_SLOT_LOCKED``, ``ERR_PARENT``, ``ERR_NO_ROOT`` unchanged
     - ``ERR_FAULT``

The unit status codes are four bits wide. Any two of them differ in at least two
bits and ``UNIT_OK`` is neither all zeros nor all ones, so one upset of a status
register always gives a code outside the unit's set. The status registers of the
PUF sequencer and the helper manager are ``igp_flop`` instances, so synthesis keeps
and never merges their bits.

.. list-table::
   :header-rows: 1

   * - Code
     - Value
   * - ``UNIT_OK``
     - ``4'b0101``
   * - ``UNIT_POWER``
     - ``4'b0011``
   * - ``UNIT_HEALTH``
     - ``4'b0110``
   * - ``UNIT_BUS``
     - ``4'b1001``
   * - ``UNIT_HEADER``
     - ``4'b1010``

A posted ``ERR_FAULT`` also pulses ``o_fault_posted`` of the register front end in
the posting cycle. The alert controller sets the fatal cause ``fault`` from it, so
``o_alert_fatal`` and the zeroize follow one cycle after the post, when ``RESULT``
first shows the result. The command that posted has already cleared its active
flag, so ``DISCARDED`` counts only the queued commands.

Any status other than ``UNIT_OK`` fails the step, so a failed readout or fetch of a
reconstruct clears the root and loads no key, whatever the code. Inside the timed
window the digest and the tag check report ``UNIT_OK`` in a working block. Any other
status sets the window fault code, and the post at the end count then clears the
root and posts ``ERR_FAULT``, so the window keeps its length. A derive whose check is outside the vault's set starts neither the
Keccak unit nor the vault.

``AGE_CTRL`` and the five ``RO_`` registers are configuration registers like
``PWR_OFF``. A write to ``RO_CTRL`` whose gate field would leave 10 to 12 is
refused in the register file, so the RO front end always sees a legal exponent.
``AGE_CTRL`` is one such register. The register front end
drives its fields as ``cfg.age_enable`` and ``cfg.age_dwell`` and refuses a write
while a command runs. The PUF sequencer takes ``age_enable`` at its start and adds
``age_dwell`` to the hold count after the last write.

Response wipe
-------------

The response is wiped as soon as the KDF has absorbed it. The Keccak unit takes
the last of the 47 response lanes from the KDF client, and the client reports done
one cycle (encoder) or at most four cycles (enrollment engine, which first finishes
its last record rows) later. On that done the dispatcher pulses a response clear
and requests a ranged wipe. The clear reaches ``i_clear`` of the PUF sequencer, the
enrollment engine, the encoder and the decoder pair, which clears both copies of the
RM decoder and the GMD sequencer (each passing it on to its RS decoder) and its
delay and compare registers. All of them are idle by then, so the clear abandons no
work. The ranged wipe covers the share rows 148 to 241 after a reconstruct and the
count rows 148 to 255 after an enroll. The count rows below row 148 hold record rows
by then, because the enrollment engine writes the record in place. The wipe holds the
work RAM port for 95 or 109 cycles, one write per row and the read that zeroes the
read data register. In a reconstruct it is over long before the HMAC ends, so the tag
check never meets it, and an enroll's header and digest wait for it before the record
is stored.

Both Keccak state shares, the cross terms, the key and message shares, the keystream
generator and the vault keep their contents, because the rest of the KDF, the HMAC
and the root key need them. The KDF's end zeroes both state shares and the cross
terms. The record rows hold only the public offsets and classes.

Secret state
~~~~~~~~~~~~

Every register and work RAM row range that holds the response r, its shares, its
one-counts, the codeword c, the mask codeword c_m or the decoded word (c XOR c_m)
is listed here, with its name below ``igp_top``.

.. list-table::
   :header-rows: 1
   :widths: 20 38 42

   * - Unit
     - Names
     - Content
   * - PUF sequencer
     - ``u_puf_seq.raw_r``, ``u_puf_seq.wdata_r``, ``u_puf_seq.slot_a_r``,
       ``u_puf_seq.slot_b_r``
     - Raw PUF word, its complement for the write-back, shares A and B of the
       buffered words
   * - RO front end
     - ``u_puf_seq.u_ro.count_r``, ``u_puf_seq.u_ro.diff_r``,
       ``u_puf_seq.u_ro.total_r``, ``u_puf_seq.u_ro.sum_r``,
       ``u_puf_seq.u_ro.bits_r``, ``u_puf_seq.u_ro.ties_r``,
       ``u_puf_seq.u_ro.out_word_r``
     - The counts of a pair, their difference, a finished sum, the sums S, the word
       being built, its tied bits and the finished word. The classes
       (``cls_r``, ``out_cls_r``, ``raw_cls_r``, ``slot_cls_r``) are public
   * - Enrollment engine
     - ``u_enroll.stage_a_r``, ``u_enroll.stage_b_r``, ``u_enroll.carry_r``,
       ``u_enroll.buffer_r``, ``u_enroll.response_r``, ``u_enroll.tie_r``,
       ``u_enroll.lane_a_r``, ``u_enroll.lane_b_r``
     - Shares of a word pair, the pair rebuilt and its count carry, the five
       count planes of a block, r of a block, the tie words, the refreshed lane
       shares (r XOR u, u)
   * - Encoder
     - ``u_encoder.u_rs_enc.codeword_r``, ``u_encoder.u_binary_enc.codeword_r``
     - c during an enroll, c_m during a reconstruct
   * - Encoder
     - ``u_encoder.y_r``, ``u_encoder.feed_y_r``, ``u_encoder.skid_symbol_r``,
       ``u_encoder.skid_bit_r``, ``u_encoder.lane_a_r``, ``u_encoder.lane_b_r``
     - Masked word of the block being read and of the feed register, decoded
       blocks held in the skid buffer, the refreshed lane shares
   * - RM decoder, copy A and copy B
     - ``u_pair.u_rm_a.feed_y_r``, ``u_pair.u_rm_a.ping_r``,
       ``u_pair.u_rm_a.pong_r``, ``u_pair.u_rm_a.u_top_two.low_r``,
       ``u_pair.u_rm_a.u_top_two.high_r``, ``u_pair.u_rm_a.u_top_two.sym_r``,
       ``u_pair.u_rm_a.feed_sym_r``, ``u_pair.u_rm_a.partial_r``,
       ``u_pair.u_rm_a.acc_r``, ``u_pair.u_rm_a.corr_bit_r``,
       ``u_pair.u_rm_a.corr_mag_r``, and the same registers of ``u_pair.u_rm_b``
     - Masked word of a block, transform values, level-1 index, the decoded level-1
       symbol of a level-2 block, its correlation, level-2 bit and reliability
   * - GMD sequencer, copy A and copy B
     - ``u_pair.u_gmd_a.rx_r``, ``u_pair.u_gmd_a.cand_r``,
       ``u_pair.u_gmd_a.chosen_r``, ``u_pair.u_gmd_a.chosen_bit_r``, and the same
       registers of ``u_pair.u_gmd_b``
     - Received word, trial candidate, decoded words of both levels
   * - RS decoder, copy A and copy B
     - ``u_pair.u_gmd_a.u_syndrome.syndrome_r``, ``u_pair.u_gmd_a.u_dec.queue_r``,
       ``u_pair.u_gmd_a.u_dec.window_r``, ``u_pair.u_gmd_a.u_dec.lambda_r``,
       ``u_pair.u_gmd_a.u_dec.b_r``, ``u_pair.u_gmd_a.u_dec.omega_r``,
       ``u_pair.u_gmd_a.u_dec.delta_r``, and the same registers of
       ``u_pair.u_gmd_b``
     - Syndromes and key equation terms, which carry the error pattern
   * - Decoder pair
     - ``u_pair.feed_y_d_r``, ``u_pair.rm_out_d_r``, ``u_pair.gmd_out_d_r``
     - Masked words on their way to copy B, and the symbols, margins, reliabilities
       and decoded blocks of copy A on their way to the comparator
   * - Work RAM
     - ``u_wram.u_ram.rdata_r``
     - Read data register, the last row read
   * - Work RAM
     - ``u_wram.u_ram.mem``, rows 148 to 241
     - Shares A and B during a reconstruct
   * - Work RAM
     - ``u_wram.u_ram.mem``, rows 148 to 255
     - One-counts above the record during an enroll
   * - Work RAM
     - ``u_wram.u_ram.mem``, row 4 + 3b of block b
     - r of an RO enroll, from its readout until its majority pass turns each row
       into the offset

The Keccak unit takes a lane in a cycle in which ``u_keccak.i_lane_valid`` and
``u_keccak.o_lane_ready`` are both high. The last response lane of a KDF is the one
with ``u_keccak.i_lane_last`` high while ``u_keccak.mode_r`` is ``KM_KDF``. The
client is ``kc_client`` (``KC_ENROLL`` or ``KC_ENCODER``). The response clear is
``secret_clear``, the ranged wipe request ``wram_range_wipe`` and its busy flag
``u_wram.o_range_busy``.

Counting the cycle in which the Keccak unit takes the last response lane as cycle
0, every register in the table reads zero from the cycle below on, and so do the
rows of the ranged wipe.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Command
     - Registers except the read data register
     - Work RAM rows
     - Work RAM read data register
   * - RECONSTRUCT
     - 3
     - 148 to 241 from 97
     - 98
   * - ENROLL
     - 6 at the latest
     - 148 to 255 from 114 at the latest
     - 115 at the latest

PUF sequencer
-------------

The sequencer is built from four modules. ``igp_puf_seq`` is the common part and
the one the top level instantiates. It holds the command control, the source
selection, the raw capture register, the health tests, the share split, the share
buffer and the output stage. ``igp_puf_sram`` is the SRAM front end (reads, capture
timing, complement write-back, H and the dwell), and ``igp_puf_ro`` the RO front end
(gate timer, count reads, sums and classes). ``igp_pwr_hs`` runs the power handshake
of one domain and is instantiated twice, as ``u_sram_hs`` and ``u_ro_hs``. The
handshake runs on the sequencer's gated clock, except for its acknowledge
synchronizer, which runs on the ungated clock (see Clock request).

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - State
   * - ``igp_puf_seq``
     - ``C_IDLE``, ``C_POWER`` (a readout in progress), ``C_DRAIN`` and ``C_DONE``,
       which reports the status. ``RO_CTRL.source`` is sampled into ``ro_r`` at the
       start, and only the selected domain's handshake is started.
   * - ``igp_pwr_hs``
     - ``H_WAIT_LOW``, ``H_WAIT_ACK`` and ``H_SETTLE`` for the power-up, ``H_ON``
       while the front end works (``o_powered``), and ``H_WAIT_FALL`` and ``H_OFF``
       for the power-down after the front end's release
   * - ``igp_puf_sram``
     - ``S_READ`` and ``S_DWELL``. ``AGE_CTRL.enable`` is sampled into ``age_r``
       at the start
   * - ``igp_puf_ro``
     - ``R_POWER``, then per measurement ``R_RUN``, ``R_STOP``, ``R_READ`` and
       ``R_GAP``, and ``R_DRAIN`` after the last one

Both front ends hand their words to the raw capture register ``raw_r``, so the
health tests, the share split, the share buffer and the work RAM stores are the same
for both sources. A word is taken only while the share buffer has room for it. The
RO class bits of an enroll ride beside each word in ``raw_cls_r`` and ``slot_cls_r``
to ``o_word_cls``, which is zero for SRAM words and in a reconstruct. The common part
finishes when the handshake's off-time wait is over and its own pipeline and the
front end are empty.

.. list-table::
   :header-rows: 1
   :widths: 28 10 62

   * - Register
     - Bits
     - Content
   * - ``timer_r`` (``igp_pwr_hs``)
     - 16
     - Cycles in the current waiting state, for the timeouts and the settle time
   * - ``u_ack_sync`` (``igp_pwr_hs``)
     - 2
     - Acknowledge synchronizer, two flops on the ungated clock (``i_sync_clk``)
   * - ``flush_r`` (``igp_pwr_hs``)
     - 2
     - Cycles in ``H_WAIT_LOW`` before the request may rise
   * - ``off_r`` (``igp_pwr_hs``)
     - 16
     - Off-time, reset by ``i_rst_n`` only
   * - ``hold_r`` (``igp_puf_sram``)
     - 18
     - H while the request is high, then the rest of the dwell
   * - ``cs_r``, ``we_r``, ``addr_r`` (``igp_puf_sram``)
     - 1, 1, 8
     - PUF SRAM select, write enable and address
   * - ``sample_addr_r`` (``igp_puf_sram``)
     - 8
     - Address of the word whose read data are on ``i_puf_rdata``
   * - ``raw_r``, ``wdata_r`` (``igp_puf_seq``)
     - 32, 32
     - Word for the health tests and the shares, and the SRAM word's complement for
       the write-back. Each is zero in every other cycle
   * - ``sum_r`` (``igp_puf_ro``)
     - 32 x 21
     - The sums S of an RO enroll, one per pair, rotated so that ``sum_r[0]`` always
       holds the pair in the difference register

Reads and writes
~~~~~~~~~~~~~~~~

A read of word k in cycle t returns its data in cycle t + 1. ``raw_r`` takes the word
and, with anti-aging on, ``wdata_r`` takes its complement straight from
``i_puf_rdata``, so the write data are never rebuilt from the shares. Cycle t + 2 is
the write of word k, and the SRAM front end issues no read for that cycle. A read is
issued only while the two-entry share buffer has room for its data, so reads and
writes interleave singly or in pairs, depending on how fast the words are taken. In
store mode a word is read and written every three cycles, and in an enroll the
enrollment engine sets the pace at about five cycles a word. Both stay well inside
the specification's bound of 1,024 cycles from the first read to the last write,
which an assertion checks.

With anti-aging off no write is made, and the front end releases the request in the
cycle after the last read data are sampled.

Dwell
~~~~~

One counter holds both H and the dwell. ``hold_r`` counts the cycles with the request
high from the first one, so it holds H - 1 in the cycle of the last write. In that
cycle it is loaded with H - 1 plus ``AGE_CTRL.dwell`` and the front end enters
``S_DWELL``, where the counter counts down. The request falls in the cycle after the
counter reaches zero, which is cycle W + H + dwell + 1. The 18 bits hold the largest
H plus the largest dwell, and assertions check the specification's bounds on both.

RO measurements
~~~~~~~~~~~~~~~

The RO front end samples the gate exponent at its start and times each run with a
12-bit timer, so ``o_ro_run`` is high for exactly 2^e cycles. The stop wait and the
gap before the next run use the same timer. The read data pass through a pipeline of
registers: the port data, the two counts with their window checks, the difference
(enroll only) and the new sum of the pair. The class of a finished sum is decided in
``igp_puf_ro_class`` from the sum and the thresholds, shifted by 16 - e so that the
compare is exact. A word is built in ``bits_r`` (with ``ties_r`` and ``cls_r`` in an
enroll), the tie word is requested once the word is complete, and the finished word
waits in ``out_word_r`` until the common part takes it. The measurement that would
complete the next word does not start its reads while the build registers are still
full, so a slow consumer stalls the front end and never loses a word.

The 32 sums of an enroll form a shift register. Every measurement reads all 32 pairs
in pair order, one difference per read, so the pair in the difference register is
always the pair at the head, ``sum_r[0]``. Each difference is added to the head, and
the register shifts by one with the new sum entering at ``sum_r[31]``. After the 32
differences of a measurement the sums are back in pair order. The last measurement of
a group passes the new sum to ``total_r`` for the class decision and shifts in zero,
so the sums are zero again when the group ends. A clear or reset zeroes all of them
and leaves the head at pair 0. The adder therefore reads one fixed register and
writes one fixed register, with no pair select or write decode. ``a_sum_head``
checks that the head belongs to the pair in the difference register, and
``a_sum_aligned`` that the head is at pair 0 in the stop wait and in idle. If you
change the read order or skip a pair, the sums of the other pairs move with it.

Each count is checked against the window as it arrives, and ``window_fail_r`` stays
set until the next start. The class 0 count is compared with ``RO_CTRL.class0_max``
once the last word has left, and the common part adds both flags to its own bias and
stuck-word tests.

Off-time
~~~~~~~~

``off_r`` counts the consecutive cycles in which the synchronized acknowledge and the
request of its domain are both low, and restarts whenever either is high. It stops
once it reaches ``PWR_OFF``, so it does not toggle in idle. The request rises only
from ``H_WAIT_LOW`` with the counter at ``PWR_OFF``, the acknowledge low and
``flush_r`` at two. A normal power-down waits in ``H_OFF`` for the same counter, so
the readout ends at the cycle that a count in ``H_OFF`` alone would give. Each domain
keeps its own counter.

Only reset restarts the counter, and no clear does. A zeroize can drop the request in
the middle of the write-back, when part of the array holds the complement, and the
next power-up must still find the array discharged. Because the counter runs
whatever the handshake's state, and restarts on every rise of the synchronized
acknowledge even while the sequencer is idle (see Clock request), every kind of
power-down is covered: a normal end, a falling-acknowledge timeout, a clear and a
reset, and an acknowledge that rises and falls again by itself after any of them.

The handshake's assertion ``a_rise_after_off`` checks every rise of the request
against a count of its own on the ungated clock: the cycles in a row with the request
low and the acknowledge low behind a two-flop synchronizer model of its own. It does
not read the design's synchronizer or off counter, and its clock never stops, so it
sees an acknowledge that the sequencer's clock would miss.

In ``H_WAIT_LOW`` and ``H_OFF`` the timer counts only the cycles with the
acknowledge high, so a long off-time never times out. An acknowledge that stays high
before a power-up fails the command after ``PWR_TIMEOUT`` cycles, and one that rises
again in ``H_OFF`` without a request ends the readout with a power failure in the
same way.

Clock request
~~~~~~~~~~~~~

The off counter must keep running after the sequencer returns to idle, for example
after a zeroize, a falling-acknowledge timeout or a reset, and it must restart on
every rise of the acknowledge, also one that comes while the sequencer is idle and
its clock is stopped. Each handshake therefore synchronizes its acknowledge in
``u_ack_sync`` on the ungated clock (``i_sync_clk``, the block's ``i_clk``), reset by
the sequencer's reset copy, so the synchronizer follows the acknowledge in every
cycle. The rest of the handshake, the off counter included, runs on the sequencer's
gated clock. Each handshake raises its clock request while its synchronized
acknowledge is high or its off counter is below ``PWR_OFF``, and ``o_clk_req`` is the
OR of the two requests, which the top level adds to the sequencer's wake terms.
``o_busy`` keeps its meaning, a readout in progress. Once both counts are over and
both acknowledges are low, the clock stops, and only the synchronizers run on.

The clock gate's enable is combinational from the wake terms, and the latch of
``igp_cg`` takes it while the clock is low. A synchronized acknowledge that is high
in cycle t, for one cycle or more, therefore gives the gated clock an edge at the end
of cycle t, and at that edge the off counter sees the acknowledge and restarts. The
counter's own request then holds the clock until it has counted ``PWR_OFF`` cycles
again. An acknowledge that rises and falls by itself while the sequencer is idle,
after the off-time of a readout or of a rising-acknowledge timeout, so restarts the
off-time like any other, and ``i_cg_test_en``, which only forces the gates open,
changes nothing. The acknowledge's rise at the port reaches the settle wait two
cycles later, through the two synchronizer flops.

The request waits two cycles in ``H_WAIT_LOW`` for ``flush_r``. A synchronizer that
never stops does not need the wait, and it is kept to leave the readout's timing as
the tests and the model know it.

Encoder
-------

``igp_encoder`` draws the codeword, builds the masked feed of a reconstruct and
rebuilds the response lanes after the decode. The level-1 word a_0 to a_46 is held
in ``igp_rs_enc`` and the level-2 word s_0 to s_46 in ``igp_binary_enc``. Every
RM(1,6) block word is formed by an ``igp_rm_enc`` instance.

.. list-table::
   :header-rows: 1
   :widths: 26 12 62

   * - Port
     - Width
     - Function
   * - ``i_start``, ``i_op``, ``o_busy``, ``o_done``
     - 1, 2, 1, 1
     - Start and done of ``ENC_DRAW``, ``ENC_FEED`` or ``ENC_REBUILD``
   * - ``o_ent_req``, ``i_ent_ack``, ``i_ent_data``
     - 1, 1, 32
     - Message words
   * - ``i_cw_index``, ``o_cw_bits``
     - 6, 64
     - Block b and its word RM(a_b, s_b), for the enrollment engine
   * - ``o_ram_req``, ``o_ram_we``, ``o_ram_addr``, ``o_ram_wdata``,
       ``o_ram_wmask``, ``i_ram_gnt``, ``i_ram_rdata``
     - 1, 1, 8, 64, 64, 1, 64
     - Work RAM client, reads only
   * - ``o_feed_valid``, ``o_feed_y``, ``o_feed_cls``, ``o_feed_index``,
       ``i_feed_ready``
     - 1, 64, 128, 7, 1
     - RM feed of both passes
   * - ``i_level_done``
     - 1
     - Level 1 is decoded, so the level-2 blocks may move
   * - ``o_cand_index``, ``i_cand_symbol``, ``i_cand_bit``, ``o_cand_read``
     - 6, 6, 1, 1
     - Read of the decoded level-1 symbol and level-2 bit of a block
   * - ``o_lane_valid``, ``o_lane_a``, ``o_lane_b``, ``o_lane_last``,
       ``i_lane_ready``
     - 1, 64, 64, 1, 1
     - Rebuild lanes
   * - ``i_refresh``, ``i_refresh_valid``
     - 64, 1
     - Lane refresh word of the keystream generator

Draw
~~~~

A draw zeroes the parity of both levels and writes each entropy word straight into
the message bits it carries. Word w fills message bits 32w to 32w + 31, so a level-1
symbol can span two words (symbol 5 takes bits 30 and 31 of word 0 and bits 0 to 3
of word 1). After the ninth word both messages are divided by their generators, one
step per cycle for 39 cycles. Each step feeds symbol 0 into the RS parity register
and rotates the 39 message symbols down by one place, so the message is back in
place after the last step. The level-2 division takes bit 0 in the same way and stops
after its 23 message bits. The done follows 40 cycles after the ninth word.

The enrollment engine reads the codeword through ``i_cw_index``. ``o_cw_bits`` is
combinational from the codeword registers.

Feed
~~~~

``ENC_FEED`` runs both passes of a reconstruct. For block b the encoder reads five
rows, in this order:

.. list-table::
   :header-rows: 1
   :widths: 24 16 60

   * - Row
     - Address
     - Use
   * - Share A
     - 148 + b
     - Loaded into ``y_r``
   * - Offset h
     - 4 + 3b
     - XORed into ``y_r``
   * - Classes, low
     - 5 + 3b
     - Bits 63 to 0 of ``feed_cls_r``. RM(c_m) of the block is XORed into ``y_r``
       in the same cycle
   * - Classes, high
     - 6 + 3b
     - Bits 127 to 64 of ``feed_cls_r``
   * - Share B
     - 195 + b
     - ``feed_y_r`` takes ``y_r`` XOR share B

``y_r`` holds share A, then A XOR h, then A XOR h XOR RM(c_m), so r' XOR h, which is
the codeword plus the errors, is never held in a register. If you change the read
order, keep the mask ahead of share B for this reason. ``o_feed_y`` comes from
``feed_y_r``, so the XOR with share B is registered before it reaches the pair.

The class rows and share B are written into the feed register, so they are read
only while it is empty. The share A and offset rows of the next block are read while
the pair still holds the current one. In level 1 the RM decoder takes a block every
24 cycles and the next block is always ready. In level 2 the five reads set the pace
of one block every 5 cycles.

After level-1 block 46 has moved, the encoder reads level-2 block 0 into the feed
register but keeps ``o_feed_valid`` low until ``i_level_done`` has been high in
``ENC_FEED``. The valid rises in the next cycle, so feed index 47 moves in the cycle
after the level-1 done. While a block is offered, ``o_cand_index`` holds its block number.

Rebuild
~~~~~~~

For block b the rebuild reads the offset row 4 + 3b. In the cycle the row returns,
``o_cand_read`` is high and ``o_cand_index`` is b, and the encoder takes the decoded
symbol a'_b and bit s'_b. It loads lane A with RM(a'_b, s'_b) XOR h_b XOR u and
lane B with RM of the mask block XOR u (see Lane refresh). A two-entry skid buffer
keeps the rows that return while the lane register is full, so the encoder always
has a lane ready when the Keccak unit takes one. Lane 46 carries ``o_lane_last``, and
the done follows one cycle after it is taken.

Cycle counts
~~~~~~~~~~~~

Every count depends only on the work RAM grants, the feed ready, the level-1 done and
the lane ready, never on data. Inside the timed window the PUF sequencer and the
enrollment engine are idle, so every encoder read is granted at once. Take S as the
start cycle and L as the cycle in which ``i_level_done`` is high. The figures are
those of the encoder testbench in its fixed timing.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Event
     - Cycle
   * - Feed index 0, the first level-1 block, moves
     - S + 7
   * - Feed index 46, the last level-1 block, moves
     - S + 1,111
   * - Feed index 47, the first level-2 block, moves
     - L + 1
   * - Feed index 93 moves
     - L + 231
   * - Feed done
     - L + 232
   * - Rebuild: first lane valid
     - S + 3
   * - Rebuild done, with the Keccak unit ready from the start, taking 17 lanes and
       then permuting for 144 cycles
     - S + 338

Registers
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Register
     - Content
   * - ``u_rs_enc.codeword_r``, ``u_binary_enc.codeword_r``
     - Level-1 and level-2 words of c (enroll) or c_m (reconstruct)
   * - ``y_r``
     - Masked word of the block being read
   * - ``feed_y_r``, ``feed_cls_r``, ``feed_index_r``
     - Feed register
   * - ``feed_full_r``, ``feed_valid_r``, ``level_seen_r``
     - The feed register holds a block, the block is offered, the level-1 done has
       been seen
   * - ``skid_offset_r``, ``skid_symbol_r``, ``skid_bit_r``
     - Offset rows and decoded blocks of the rebuild that wait for the lane register
   * - ``lane_a_r``, ``lane_b_r``
     - Refreshed lane shares

Helper-data manager
-------------------

``igp_helper`` moves the helper record between the NVM and rows 0 to 147 of the work
RAM, writes its header and tag, streams it to the Keccak unit and compares its tag.
The AHB-Lite bursts run in ``igp_ahb_mgr`` and the record rows are read ahead into a
buffer of four rows in ``igp_rec_reader``. Row i holds record words 2i (bits 31:0)
and 2i + 1 (bits 63:32).

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Operation
     - Action
   * - ``HLP_HEADER``
     - Writes the header word of the selected source into bits 31:0 of row 0 and
       zeros into the tag bytes (bits 63:32 of row 0, rows 1 to 3)
   * - ``HLP_FETCH``
     - Reads the record from the NVM into rows 0 to 147 and checks the header word
   * - ``HLP_DIGEST``
     - Streams rows 0 to 147 to the Keccak unit with the tag bytes zero
   * - ``HLP_TAG_WRITE``
     - Writes the 28 tag bytes of ``i_tag`` into rows 0 to 3
   * - ``HLP_TAG_CHECK``
     - Compares rows 0 to 3 with ``i_tag`` and sets the tag code
   * - ``HLP_STORE``
     - Writes rows 0 to 147 to the NVM

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Port
     - Width
     - Function
   * - ``i_start``, ``i_op``, ``o_busy``, ``o_done``, ``o_status``
     - 1, 3, 1, 1, 4
     - Start and done of an operation, with its unit status
   * - ``i_cfg``
     - ``config_t``
     - ``nvm_base``, ``bus_retry`` and ``ro_source``. The other fields are not used
   * - ``i_tag``, ``o_tag_code``
     - 224, 2
     - Tag from the Keccak unit, and the result of the tag check
   * - ``o_ram_req``, ``o_ram_we``, ``o_ram_addr``, ``o_ram_wdata``,
       ``o_ram_wmask``, ``i_ram_gnt``, ``i_ram_rdata``
     - 1, 1, 8, 64, 64, 1, 64
     - Work RAM client
   * - ``o_lane_valid``, ``o_lane``, ``o_lane_last``, ``i_lane_ready``
     - 1, 64, 1, 1
     - Digest lanes, lane A only
   * - ``o_haddr`` to ``o_hwdata``, ``i_hrdata``, ``i_hready``, ``i_hresp``
     - AHB-Lite
     - Manager port
   * - ``o_recov_bus``, ``o_fsm_err``
     - 1, 1
     - Bus alert with the done of a failed transfer, and the state check

Bursts
~~~~~~

The 296 words move in 19 bursts in address order. Bursts 0 to 17 are INCR16 and
burst 18 is INCR8 (words 288 to 295). Burst k opens with NONSEQ at ``NVM_BASE`` +
64k, and ``o_htrans`` is IDLE for at least one cycle between bursts. A fetch keeps
the low word of each row and writes the row when its high word arrives, one write
every second beat. A store opens a burst only when the read-ahead buffer is full,
because a burst cannot pause without BUSY and the buffer refills two words per work
RAM read while the bus takes one per beat.

In the second cycle of an ERROR response the manager drives IDLE, and it then
restarts the same burst from its first address. A store also rewinds the read-ahead
to row 8k of burst k. A burst is restarted at most ``BUS_RETRY.limit`` times, and
one more ERROR ends the operation with ``UNIT_BUS`` and ``o_recov_bus``. A clear lets
a burst in flight finish its beats, with read data dropped and write data zero, and
starts no further burst.

Header check
~~~~~~~~~~~~

The fetch keeps word 0 and, after the last beat, compares all 32 bits with the
header word of the source selected by ``RO_CTRL.source`` (0x01280201 for the PUF
SRAM, 0x01281201 for the RO array). Any other version, code, source or length
gives ``UNIT_HEADER``, so a release 1.x record (0x02180101) fails before the window
opens. A bus failure takes precedence over the header. The enroll writes the same
word with ``HLP_HEADER``.

Digest stream
~~~~~~~~~~~~~

``HLP_DIGEST`` sends the 148 rows in order as lanes, with the tag bytes forced to
zero and every other bit as stored, the pad rows 145 to 147 included. Row 147
carries ``o_lane_last``. The Keccak unit takes 17 lanes per SHA3-256 block, so the
record fills eight blocks and 12 lanes of the ninth, to which it adds the padding.
Any bit of the pad rows that is not zero therefore changes the digest and the tag.

The reader is the lowest work RAM client. In the timed window it shares the RAM with
the encoder's feed and reads only in the cycles that the feed leaves free. It holds
up to four rows, and it asks for a row while a row is left and the buffer, counting
the read in flight, has room. When and how often it is granted, and when the Keccak
unit takes a lane, decide the timing of the stream. The record's contents never do.

Cycle counts
~~~~~~~~~~~~

Take S as the cycle of the start, which is window count 1 in a reconstruct. In the
window the encoder's level-1 feed reads the work RAM in cycles S + 1 to S + 12 and
then in five consecutive cycles of every 24 from S + 32. In a working block the
level-2 feed starts after the level-1 done, when the digest has already ended. The
Keccak unit permutes for 144 cycles after the 17th lane of each block and after the
last lane. The figures are those of the unit testbench, whose window timing gives
the same cycles as the top level.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Event
     - Reconstruct window
     - Enroll
   * - First lane taken
     - S + 15
     - S + 3
   * - Last lane (row 147) taken
     - S + 1,333
     - S + 1,302
   * - Helper done
     - S + 1,334
     - S + 1,303

In a reconstruct the Keccak unit reports the digest done at S + 1,479, at window
count 1,480, which is 1,483 cycles after the window opens with the record's last
beat. A tag check takes 7 cycles from its start to its done.

Assertions
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Check
   * - ``a_ram_rows``, ``a_header_rows``
     - Every work RAM access is in rows 0 to 147, header and tag writes in rows 0 to 3
   * - ``a_record_address``, ``a_record_word``
     - Every NVM address phase lies in the 296 words from ``NVM_BASE``
   * - ``a_burst_address``, ``a_seq_increment``, ``a_no_page_cross``, ``a_no_busy``
     - Burst starts, word steps, no 1 KB crossing and no BUSY
   * - ``a_ram_hold``, ``a_lane_stable``
     - Work RAM requests and digest lanes hold until taken
   * - ``a_store_data``, ``a_row_write_free``
     - A store beat always has buffered data, a fetched row never waits for the
       write register
   * - ``a_source_stable``
     - ``RO_CTRL.source`` holds while an operation runs

RM decoder
----------

``igp_rm_dec`` decides one RM(1,6) block at a time, at the level that ``i_level``
selects. In the level-1 pass it runs the weighted 64-point FHT and gives the index
and margin of the block. In the level-2 pass it correlates the block with the
decoded level-1 symbol on ``i_feed_sym`` and gives the received bit and its
reliability. Both passes read the same feed buffer and leave through the same
outputs.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Port
     - Width
     - Function
   * - ``i_level``
     - 1
     - Level of the pass, 0 for level 1 and 1 for level 2. It must hold while
       ``o_busy`` is high
   * - ``i_feed_valid``, ``i_feed_y``, ``i_feed_cls``, ``i_feed_sym``,
       ``o_feed_ready``
     - 1, 64, 128, 6, 1
     - Block feed. ``i_feed_sym`` is the decoded level-1 symbol a'_b and is used in
       the level-2 pass only
   * - ``o_sym_valid``, ``o_sym``, ``o_margin``
     - 1, 6, 9
     - One-cycle result. Level 1 gives the index u and its margin, level 2 the
       received bit in ``o_sym[0]`` (the other bits zero) and \|v_b\|
   * - ``o_busy``, ``o_fsm_err``
     - 1, 1
     - A block is in flight, and the one-hot check

Level 1
~~~~~~~

The transform works on four rows of 16 points. Each cycle reads one row, runs 8
butterflies and writes the sums to the lower half and the differences to the upper
half of the other buffer (``ping_r``, ``pong_r``), so a stage takes 4 cycles and the
six stages 24. ``igp_rm_top_two`` ranks the last stage as it leaves the butterflies
and forms the index and the margin. A block always waits 20 cycles in the feed
buffer before its first stage, the time a block accepted behind another needs, so
its result leaves 48 cycles after acceptance whatever ran before it. The feed buffer
is free again once stage 0 has read its last row, so back-to-back blocks move every
24 cycles.

Level 2
~~~~~~~

The feed buffer takes the block's symbol into ``feed_sym_r``, and the linear word
parity(a'_b AND k) of that symbol flips each bit as stage 0 reads it. The 16 weighted
terms of a row are then the terms of F(a'_b) at those points. An adder tree sums
them into ``partial_r``, ``acc_r`` adds the four rows, and ``corr_bit_r`` and
``corr_mag_r`` take the sign and the magnitude. A level-1 block loads symbol zero,
so its reads flip no bit. The feed is ready again in the cycle that reads the last
row, so level-2 blocks move every 4 cycles and each result leaves 7 cycles after
acceptance. ``level_r`` takes ``i_level`` with each block and selects the result
registers that drive ``o_sym`` and ``o_margin``.

.. list-table:: Cycle counts, independent of the data
   :header-rows: 1
   :widths: 40 20 20 20

   * - Count
     - Level 1
     - Level 2
     - At RM(1,4), levels 1 and 2
   * - Cycles between back-to-back blocks
     - 24
     - 4
     - 4 and 1
   * - Acceptance to result
     - 48
     - 7
     - 11 and 4

GMD sequencer
-------------

``igp_gmd`` decodes both levels of a reconstruct in turn after one ``i_start``. It
receives the 47 level-1 symbols with their margins, runs five trials through its
``igp_rs_dec``, pulses ``o_level_done`` and then receives the 47 level-2 bits with
their reliabilities and runs five more trials. ``o_done`` follows the last level-2
trial. The syndromes (``u_syndrome``) and the ranking of the eight least reliable
blocks (``u_rank``) take each symbol as it arrives and restart at the level-done
cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Port
     - Width
     - Function
   * - ``i_start``, ``o_busy``
     - 1, 1
     - Start of a decode, busy until its ``o_done``
   * - ``i_sym_valid``, ``i_sym``, ``i_margin``
     - 1, 6, 9
     - Results of the RM decoder. No symbol may arrive while trials run or in the
       level-done cycle
   * - ``o_level_done``
     - 1
     - One-cycle pulse after the last level-1 trial. The decoded level-1 word can
       be read from this cycle on
   * - ``o_done``, ``o_fail``
     - 1, 1
     - One-cycle pulse after the last level-2 trial, and a level without a passing
       trial
   * - ``o_trial_pass``
     - 10
     - Pass flags of the level-1 trials in bits 4 to 0 and of the level-2 trials in
       bits 9 to 5
   * - ``i_cand_index``, ``o_cand_symbol``, ``o_cand_bit``
     - 6, 6, 1
     - Read port of the decoded level-1 symbol and level-2 bit of a block
   * - ``o_fsm_err``
     - 1
     - One-hot check of the sequencer and its RS decoder

Trial i erases the first 2i blocks of the ranking. Trials follow each level's last
symbol and each other back to back, and the RS decoder takes 79 cycles from its
start to its done, so each level ends 401 cycles after its last symbol. The state
machine (``IDLE``, ``RECV``, ``LAUNCH``, ``RUN``, ``LEVEL``, ``DONE``) and
``level_r`` select the level, and every trial runs whatever the earlier ones gave.

The RS decoder streams the corrected word in block order. ``cand_r`` collects it
and ``rx_r`` rotates past the stream, so the received word is back in place for the
next trial. The RS decoder also keeps ``binary_r``, which falls at the first
corrected symbol other than 0 or 1. A level-1 trial passes when the recheck
syndromes are zero, and a level-2 trial when they are zero and ``binary_r`` is still
set. Trial 0 and the first passing trial load the decoded word of their level:
``chosen_r`` takes the level-1 candidate, and ``chosen_bit_r`` bit 0 of each
level-2 symbol, which is the whole symbol when the trial passes. With five trials of
two erasures, level-1 trial 4 erases eight blocks and always passes, so ``o_fail``
can only come from level 2.

Decoder pair
------------

``igp_dec_pair`` holds copy A (``u_rm_a`` and ``u_gmd_a``) and copy B (``u_rm_b`` and
``u_gmd_b``) of the RM decoder and the GMD sequencer, unchanged modules with their
own RS decoders. Copy A takes the pair's inputs directly and drives every output
that the block uses. Copy B takes every input through ``PAIR_DELAY`` (2) stages of
delay registers and runs the same work two cycles later. Its outputs go only to
the comparator.

Each copy forms the two level-2 inputs of its RM decoder itself. The level is set at
every accepted transfer from the transfer's feed index (1 from index 47 on) and is
held in ``level_a_r`` or ``level_b_r`` until the next one. The encoder already shows
index 47 while block 46 is still in the RM decoder, so the level cannot be taken from
the index alone. The level-1 symbol of a level-2 block is the copy's own decoded
level-1 symbol of that block, which the GMD read port gives at ``i_cand_index``. The
encoder holds the offered block's number there during the feed. Copy B reads its own
GMD copy at its delayed index, so the two copies never share a decoded symbol.

.. list-table::
   :header-rows: 1
   :widths: 24 10 66

   * - Port
     - Dir
     - Function
   * - ``i_rm_clk``, ``i_gmd_clk``
     - in
     - Gated clocks of the RM side and the GMD side of both copies
   * - ``i_flag_clk``
     - in
     - Ungated clock of the lockstep flag
   * - ``i_rst_n``, ``i_clear``
     - in
     - Reset and clear of both copies and every delay and compare register
   * - ``i_feed_valid``, ``i_feed_y``, ``i_feed_cls``, ``i_feed_index``,
       ``o_feed_ready``
     - in, out
     - RM feed of both passes, with its 7-bit feed index, 47 x pass + block
   * - ``i_gmd_start``
     - in
     - Start of a decode
   * - ``i_cand_index``, ``o_cand_symbol``, ``o_cand_bit``
     - in, out
     - Read port of copy A's decoded level-1 symbol and level-2 bit of a block
   * - ``i_cand_read``
     - in
     - The encoder takes ``o_cand_symbol`` and ``o_cand_bit`` in this cycle
   * - ``o_rm_busy``, ``o_gmd_busy``
     - out
     - Copy A's busy flags
   * - ``o_pass_done``
     - out
     - One-cycle pulse, the cycle after copy A accepts feed index 46
   * - ``o_level_done``
     - out
     - Copy A's level-1 done, one cycle between the levels
   * - ``o_gmd_done``, ``o_gmd_fail``, ``o_trial_pass``
     - out
     - Copy A's done, failure (no level-2 trial passed) and the pass flags of the five
       trials of each level, level 1 in the low bits
   * - ``o_rm_clk_req``, ``o_gmd_clk_req``
     - out
     - Keep the RM or GMD clock running
   * - ``o_lockstep_err``
     - out
     - The lockstep flag holds any value other than ``CODE_GOOD``
   * - ``o_rm_fsm_err``, ``o_gmd_fsm_err``
     - out
     - One-hot check of either copy

.. list-table:: Registers outside the copies
   :header-rows: 1
   :widths: 30 70

   * - Register
     - Content
   * - ``feed_valid_d_r``, ``feed_y_d_r``, ``feed_cls_d_r``, ``feed_index_d_r``
     - Delayed feed of copy B, RM clock
   * - ``level_a_r``, ``level_b_r``
     - Level of each copy's last accepted block, RM clock
   * - ``pass_a_r``, ``pass_b_r``
     - Each copy's pass pulse, RM clock. ``pass_a_r`` drives ``o_pass_done``
   * - ``start_d_r``, ``cand_index_d_r``
     - Delayed GMD start and candidate index of copy B, GMD clock
   * - ``cand_read_d_r``
     - Candidate reads of the last two cycles, which hold the GMD clock on
   * - ``rm_out_d_r``
     - Copy A's feed ready, RM busy, symbol valid, pass pulse, symbol and margin,
       delayed two cycles on the RM clock
   * - ``gmd_out_d_r``
     - Copy A's GMD busy, level-1 done, done, failure, trial pass flags, candidate
       symbol and candidate bit, delayed two cycles on the GMD clock
   * - ``u_check_a.count_r``, ``u_check_a.error_r`` (and ``u_check_b``)
     - Feed transfers accepted since the clear, and an index that differed
   * - ``rm_busy_d_r``, ``gmd_busy_d_r``
     - Copy A's RM busy flag or pass pulse, and its GMD busy, level-1 done or done,
       of the last two cycles, on the RM and GMD clocks, which hold each gate open until
       the compare has taken copy A's last such cycle
   * - ``u_flag.state_r``
     - Lockstep flag, two complementary bits on the ungated clock

The comparator compares ``rm_out_d_r`` and ``gmd_out_d_r`` with the same outputs of
copy B. Both sides are registers, so the compare is static while the gated clocks
are stopped, and it needs no clock of its own. The flag takes ``CODE_BAD`` in the
cycle after any difference, after a feed index error of either copy, or whenever
it holds any value other than ``CODE_GOOD``, and only reset returns it to
``CODE_GOOD``. ``o_lockstep_err`` is therefore high from the cycle after the first
cycle with a difference. Every output of both levels and both passes goes through the
compare, the level-2 bit and reliability in the symbol and margin fields.

Clear and reset reach both copies, every delay register and every compare
register in the same cycle. The compare registers take the outputs of a cleared
copy, so the compare holds across a clear in any state, and a zeroize in
mid-decode or in the two cycles after copy A finishes raises no error. Copy B
then repeats no more of the abandoned work.

Parameters
~~~~~~~~~~

``igp_dec_pair`` takes the parameters of both units. The same names reach both
copies, so the copies are always built alike.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Parameter
     - Default
     - Use
   * - ``M``, ``BUTTERFLIES``, ``VALUE_W``, ``MARGIN_BITS``
     - ``RM_M``, 8, ``FHT_VALUE_W``, ``MARGIN_W``
     - RM order and datapath of ``igp_rm_dec``. ``MARGIN_BITS`` is also the
       reliability width of ``igp_gmd``
   * - ``FIELD_W``, ``POLY``, ``N``, ``T``, ``TRIALS``, ``ERASE_STEP``
     - ``GF_M``, ``GF_POLY``, ``RS_N``, ``RS_T``, ``GMD_TRIALS``,
       ``GMD_ERASE_STEP``
     - Field width and code of ``igp_gmd`` (its ``M`` is ``FIELD_W``). ``N`` is also
       the number of blocks of a pass
   * - ``INDEX_W``
     - ``SYM_INDEX_W``
     - Width of the candidate index, the block number
   * - ``FEED_INDEX_BITS``
     - ``FEED_INDEX_W``
     - Width of the feed index and the feed counts, which hold 0 to 2 ``N`` - 1
   * - ``DELAY``
     - ``PAIR_DELAY``
     - Number of delay stages of copy B and of the compare

For the small build of the proofs you set ``M=4``, ``VALUE_W=8``,
``MARGIN_BITS=7``, ``FIELD_W=4``, ``POLY=19``, ``N=12``, ``T=2``, ``TRIALS=3``,
``ERASE_STEP=2``, ``INDEX_W=4`` and ``FEED_INDEX_BITS=5``. A GMD copy takes the low
``FIELD_W`` bits of its RM symbol, and the RM decoder takes the decoded symbol
zero-extended to ``M`` bits. Elaboration fails if ``FIELD_W`` is wider than ``M``,
if ``FEED_INDEX_BITS`` cannot count both passes or if ``DELAY`` is zero.

Compared outputs
~~~~~~~~~~~~~~~~

Each compare register stage holds one vector. When you map a flipped bit to
a field, the most significant field comes first:

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Register
     - Fields
     - Value after clear or reset
   * - ``rm_out_d_r``
     - feed ready, RM busy, symbol valid, pass pulse, symbol (``M`` bits), margin
       (``MARGIN_BITS``)
     - Feed ready set, every other bit zero
   * - ``gmd_out_d_r``
     - GMD busy, level-1 done, done, fail, trial pass flags (2 x ``TRIALS``),
       candidate symbol (``FIELD_W``), candidate bit
     - All zero

Stage 0 takes copy A's outputs and the last stage is compared with copy B. The
stages are packed with stage 0 in the low bits, so bit 0 of the whole register is
in stage 0 and its top bit in the last stage. Copy B's candidate symbol and bit are
its read of its own decoded words at ``cand_index_d_r``, so the compare of a read
lands in the second cycle after the read. During the level-2 pass the index follows
the feed, and the same compare covers the symbols that the RM decoders take.

Clock requests
~~~~~~~~~~~~~~

``o_rm_clk_req`` is high while either RM copy is busy, while either pass pulse is
high, while ``rm_busy_d_r`` shows that copy A was busy or pulsed in one of the last
two cycles, and while ``feed_valid_d_r`` holds a valid. ``o_gmd_clk_req`` is high
while either GMD copy is busy, while ``gmd_busy_d_r`` shows that copy A was busy,
level-1 done or done in one of the last two cycles, while copy A's level-1 done or
done is high, while the symbol valid of either RM copy is high, while ``start_d_r``
holds a start and while ``cand_read_d_r`` holds a read. Each request depends on
control flags only, so no decoded data reaches a clock enable.

The busy history adds no clock cycle to a working pair, because copy B is still
busy in those cycles. It matters when an upset makes copy A busy or pulsed alone while
the gate is shut (a set ``u_top_two.sym_valid_r``, a set ``pass_a_r`` or a GMD state
flipped to level-1 done or done, for example). Copy A's outputs of that cycle then
still reach the last compare stage, and the flag reads ``CODE_BAD`` in the third cycle
after the upset. An upset of a copy B output register or of the last compare stage
while the gate is shut sets the flag in the next cycle. An upset of compare stage 0,
like one of any other register, is seen when that side's clock next runs (at the next
decode) or wiped by a clear.

The pair requests each clock only for its own side. A GMD done or a candidate
read leaves the RM side idle, so ``o_rm_clk_req`` stays low for them. Copy B's RM
decoder reads its GMD copy's decoded word at ``cand_index_d_r``, which moves on the
GMD clock. That clock runs through the level-2 pass because both GMD copies wait for
level-2 symbols, and ``igp_top`` asserts it at every level-2 transfer.

The top level adds the feed valid and the clear as wake terms of the RM gate, and
the start, the candidate read and the clear as wake terms of the GMD gate.
Concurrent assertions in ``igp_top`` check that the RM clock runs at every feed
transfer and the GMD clock at every level-1 done, GMD done, candidate read and
level-2 transfer, each in the cycle of the use and the two cycles after, that no
response clear comes in the two cycles after a candidate read, which would drop the
compare of that read, and that no level-2 block moves before the level-1 done.

Feed index check
~~~~~~~~~~~~~~~~

``u_check_a`` counts the transfers that copy A accepts and ``u_check_b`` those
that copy B accepts from its delay registers. A transfer whose index is not the
count sets ``error_r`` at the next RM clock edge, and the flag reads ``CODE_BAD``
one cycle later, so in the second cycle after the transfer. The count is
``FEED_INDEX_BITS`` (7) bits wide and runs on across the pass boundary, so the first
level-2 transfer must carry index 47. Only the clear and reset return it to zero.

Synthesis
~~~~~~~~~

The four copy instances carry ``keep_hierarchy`` and every delay and compare
register carries ``keep``. Copy B reads no net of copy A: its inputs are the last
delay stages, and the clear and reset, which reach both copies in the same cycle.

Keccak unit
-----------

The Keccak unit holds its state in two shares of 1,600 bits (``state_a_r`` and
``state_b_r``) and folds each round over six steps, so a permutation takes exactly
144 cycles. A quarter is the 16 z positions 16q to 16q + 15 of every lane, 80 rows
of five bits. Take the lane write that ends a block as cycle T. The unit then
permutes for 144 cycles, and round r, step s falls in cycle T + 1 + 6r + s.

.. list-table::
   :header-rows: 1
   :widths: 10 40 30 20

   * - Step
     - State write
     - Cross-term registers
     - Random bits
   * - 0
     - theta, rho and pi on each share, full width
     - zero
     - none
   * - 1
     - none
     - products of quarter 0
     - 400
   * - 2
     - chi of quarter 0, iota bits 0 to 15 into share A
     - products of quarter 1
     - 400
   * - 3
     - chi of quarter 1, iota bits 16 to 31 into share A
     - products of quarter 2
     - 400
   * - 4
     - chi of quarter 2, iota bits 32 to 47 into share A
     - products of quarter 3
     - 400
   * - 5
     - chi of quarter 3, iota bits 48 to 63 into share A
     - zero
     - none

Chi is computed with domain-oriented masking in ``igp_keccak_chi``. For an output
bit x XOR (NOT y AND z), share A takes x_a XOR (NOT y_a AND z_a) XOR c_a and share
B takes x_b XOR (y_b AND z_b) XOR c_b, where c_a = (NOT y_a AND z_b) XOR m and
c_b = (y_b AND z_a) XOR m are the registered cross terms (``cross_a_r``,
``cross_b_r``) and m is one fresh bit of the keystream. The state bits of a quarter
are not written between the step that forms its cross terms and the step that
writes it, so the inner-share products see stable inputs. Bit 16 x lane + z' of
``i_rand`` masks the AND of that lane at z = 16q + z'. Outside steps 1 to 4 the
random input is gated to zero, and those keystream bits are discarded.

Each state bit is written by one source per cycle: the clear, the lane absorb, the
linear step or the chi write of its own quarter. A lane is absorbed into share A
from lane A and into share B from lane B. The root label, padding, HMAC pads and
round constants go into share A only. The key register (K_tag) and the message
register (the digest, then the inner hash) are held as share pairs (``key_a_r``,
``key_b_r``, ``message_a_r``, ``message_b_r``). An HMAC key block absorbs
``key_a_r`` XOR pad into share A and ``key_b_r`` into share B. The KDF and a derive
put the first four lanes of both shares on ``o_key_a`` and ``o_key_b`` for the key
pulse. The tag is the only value that the unit combines from its shares, in the
cycle its register is loaded. The start, the end of every operation and the clear
zero both state shares and both cross-term registers in one cycle.

The done and key valid outputs come straight from two flops (``done_r``,
``key_valid_r``), set a cycle ahead from the next FSM, permutation and mode values,
so they rise in the same cycle as a decode of the current state would. The
dispatcher's step decode behind the done takes most of the clock period, and a
decoded done missed the clock at the slow corner. The output lane select
(``out_select_r``) is formed the same way.

Output port
~~~~~~~~~~~

``KM_HASH`` (SHA3-256) and ``KM_XOF`` (SHAKE256) hash the lane stream like
``KM_DIGEST`` and ``KM_DERIVE``, but hand the result to the client instead of a
register. After the last permutation the first N state lanes leave on the output
port in both shares, one per cycle in lane order, and ``o_done`` follows the last of
them. N is 4 (``HASH_LANES``, the 32 bytes of SHA3-256) or 6 (``XOF_LANES``, 48
bytes of SHAKE256), and lane j carries output bytes 8j to 8j + 7.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Port
     - Function
   * - ``o_out_valid``
     - High in each cycle that carries an output lane
   * - ``o_out_a``, ``o_out_b``
     - Shares A and B of the lane, zero in every other cycle

The port has no ready, so the client must take each lane in its cycle. Each share is
selected from its state share by the one-hot lane select register and ANDed with it,
so no state bit reaches the port outside a valid cycle and the shares are never
combined. These modes drive no key pulse and load neither the key, the message nor
the tag register.

Take the cycle in which the unit takes the last client lane as cycle L. For a
message of 1 to 16 lanes the output runs as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cycle
     - Event
   * - L + 1
     - Padding lane written, which ends the block
   * - L + 2 to L + 145
     - Last permutation
   * - L + 146 + j
     - Output lane j, for j from 0 to N - 1
   * - L + 146 + N
     - ``o_done``, the last busy cycle. Both state shares are zeroed at its end

A message of 17k lanes ends a block with its last lane and needs one more
permutation, which moves the output by 144 cycles.

The message of an attestation derivation comes from two clients in turn. The vault
streams the root key, and the public-key engine sends the rest with the last flag. The
unit sees only the handshake, so cycles without a lane between the two clients only
delay the operation. The unit stays busy in each of them and the generator steps, as
in any other wait for a lane. With the lanes arriving back to back, the cycle count
of an operation depends only on its number of lanes.

Keystream generator
-------------------

``igp_keystream`` holds eight Trivium instances (``state_r``, 8 x 288 bits), each
computing 64 steps per cycle. Trivium's feedback taps lie at least 66 positions
from the end of each register, so 64 steps can be computed in parallel from one
state. The eight instances share one 80-bit key and take the initialization vector
{B, i}, where B is 77 bits of seed and i is the instance number. A seed draw takes
six entropy words through the entropy port's fourth client, loads the key and
vectors and runs the 1,152-step warm-up in 18 cycles with the output discarded.

The generator runs on the Keccak unit's gated clock and steps once in every cycle
in which the Keccak unit is busy. Bits 399 to 0 of a step go to chi and bits 463 to
400 are the lane refresh word u. The remaining 48 bits are not used. Every bit is
therefore used at most once. The unit clear, a zeroize, a reset and the end of a
derive zero the state, and an all-zero Trivium state gives an all-zero output, so a
command that runs the Keccak unit must seed it first. The dispatcher does so in the
seed states below and the top level asserts that the Keccak unit never starts
without a seeded generator. The keystream check below catches both faults in
hardware.

Keystream check
~~~~~~~~~~~~~~~

``igp_keystream`` forms the keystream fault from its own signals in every cycle:
``i_step`` (the Keccak unit's busy flag) high with ``seeded_r`` low, or ``i_step`` high
with the 464 used bits of the step, ``o_chi_rand`` and ``o_refresh``, all zero. The
48 unused bits of the last instance do not count. Each stream bit is the XOR of six
state bits, so the zero test is a short path of a 464-input OR tree, and it ends in
the flag alone, off the chi and lane paths.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Register
     - Content
   * - ``u_keystream.u_flag.state_r``
     - Keystream check flag, two complementary bits on the ungated clock
       (``i_flag_clk``), ``CODE_GOOD`` from reset, ``CODE_BAD`` from the cycle after
       the first faulty cycle. Only reset returns it to ``CODE_GOOD``; a clear, a
       seed or a zeroize keep it

``o_check_err`` is high while the flag holds any value other than ``CODE_GOOD``. It
goes to the alert controller, which sets ``ALERT_CAUSE.keystream`` at the next edge
unless ``i_lockstep_defer`` holds it back, and through ``igp_regs`` to the window
check. Outside a timed window the flag rises in the cycle after the faulty cycle, and
``ALERT_CAUSE.keystream``, ``o_alert_fatal`` and the zeroize flag in the second cycle
after it, so the zeroize ends a running enroll or derive before its post. The one
exception is the end of a derive. Its Keccak unit's last busy cycle carries the key
pulse, the slot write and the vault's done, and the derive posts in the next cycle. A
fault in that last cycle therefore finds the result posted and the slot written, and a
sideload acknowledge in the cycle of the post can still carry the new key, before the
zeroize clears the vault. A fault in the cycle before stops the post, but the slot is
written at the end of the last busy cycle and held for one cycle, in which the
zeroize refuses every sideload acknowledge. Neither step's bits mask anything: chi
takes random bits only in permutation steps 1 to 4, and no lane is taken after the
last block. Inside a window the flag waits for the post at the end count, which posts
``ERR_FAULT`` and clears the root key, and the cause follows one cycle after the post.
A reconstruct runs the Keccak unit only inside its window, so its faults always take
this path.

The stream bits and the seeded flag are on the Keccak unit's gated clock, the flag on
the ungated clock. When the gate closes, ``i_step`` is low and the check is quiet. The
key cone proof cuts ``o_check_err``, which is readable as ``ALERT_CAUSE.keystream``,
and checks that the flag's cone holds no key register, key share or key bus.

Lane refresh
~~~~~~~~~~~~

The encoder, the enrollment engine and the vault load their lane registers
(``lane_a_r``, ``lane_b_r``) with one fresh refresh word in both shares. Without it
lane A of the rebuild is r XOR RM(c_m), whose mask is one of the 128 words of
RM(1,6), an affine function of the six bits of a position in the block, so the lane
register does not hold a uniform value. The mean and the variance of its toggle
count are still the same for every r, which is why the encoder's leakage test
checks the refresh word of every lane directly. The refresh makes both lane
registers uniform, and the XOR of a lane pair is unchanged. A lane register loads only in a
cycle in which the generator steps, so no two lanes take the same word.

Share joins
~~~~~~~~~~~

A key's two shares meet only in the sideload acknowledge register. The sideload
block takes each port's slot into a register with its request and selects the slot
of the round-robin candidate in every cycle, whether or not a grant passes, so it
ANDs each share with the passing grant before the XOR,
and the plain key forms on no net unless an acknowledge carries it. The Keccak unit
joins the tag shares in the same way, only in the cycle the tag is taken. Both pairs
of gated nets (``ack_share_a`` and ``ack_share_b``, ``tag_low_a`` and
``tag_low_b``) carry keep attributes, so that synthesis does not move the gate
behind the XOR.

Public-key engine
-----------------

The public-key engine (``igp_pka``) does the arithmetic of the attestation key pair
on NIST P-256: the reductions that give d, k, lambda and beta, the scalar
multiplication, the inversions and the two computations of s. It is built from a
step controller with the lane source and the output register (``igp_pka``), a
microcoded sequencer (``igp_pka_seq``) that runs a constant program table
(``igp_pka_rom``), and an arithmetic unit (``igp_pka_alu``) over a pipelined 32 x 32
multiplier (``igp_pka_mul``). Field elements live in the work RAM, four 64-bit rows
per element with row 0 least significant, and the ALU holds only the operands of the
instruction it runs.

Steps
~~~~~

The dispatcher runs the engine in three steps, each started by ``i_start`` and ended
by a one-cycle ``o_done``.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Step
     - Work
   * - ``PKA_DRAW``
     - Draws 12 (``ATTEST_KEY``) or 36 (``ATTEST_SIGN``) entropy words and writes each
       into its half row: word 2i in bits 31:0 and word 2i + 1 in bits 63:32. A word
       takes at least two cycles, and ``o_done`` comes two cycles after the last
       acknowledge.
   * - ``PKA_HASH``
     - Sources the engine's lanes of one Keccak operation (share B zero), then joins
       the shares of the output lanes. Lane j of an output holds bytes 8j to 8j + 7
       of the big-endian integer, so it is written byte-reversed into row 5 - j of a
       384-bit value or row 3 - j of e, and rows 6 and 7 of a 384-bit value are
       written zero. A ``PH_MEASURE`` output is passed on as it is on
       ``o_measure_lane`` and nothing is written. A lane takes three cycles with the
       Keccak unit ready, and ``o_done`` comes four cycles after the last output lane
       of a SHAKE256 operation and two after that of a SHA3-256 one.
   * - ``PKA_RUN``
     - Runs the program from instruction 0 to its end. ``o_status`` is valid with
       ``o_done`` and the check codes are held until the clear.

The nonce message of ``PH_K1`` and ``PH_K2`` is the nonce label, the e bytes and the
nonce entropy. The engine reads the e bytes back from the e rows, byte-reversed, and
the nonce entropy from its own rows, so the two operations send the same twelve
lanes.

Arithmetic unit
~~~~~~~~~~~~~~~

Every instruction loads its operands from the work RAM into ``a_r`` and ``b_r``,
executes for a fixed number of cycles and stores ``a_r`` (and ``b_r`` for a 512-bit
result) back, shifting zeros in behind each stored row. The registers therefore hold
nothing between instructions.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Register
     - Bits
     - Use
   * - ``a_r``, ``b_r``
     - 256 each
     - Operands, the add chain's two results, the multiply-add accumulator
       {``b_r``, ``a_r``}
   * - ``acc_r``, ``top_r``
     - 288, 1
     - Montgomery sum t, the reduction input, the multiply-add scale words
   * - ``pending_r``, ``carry_r``
     - 32, 2
     - Accumulator carry, kept as the last product's high word and a small carry
   * - ``low_r``, ``factor_r``
     - 32 each
     - t_0 of the iteration, Montgomery word factor m
   * - ``mask_r``
     - 1
     - Swap mask of the current ladder step
   * - ``scalar_r``
     - 320
     - Blinded scalar k' = k_1 + m n, shifted left once per ladder step
   * - ``executed_r``
     - 320
     - Swap masks as the select used them, one bit per step
   * - ``chain_k_r``
     - 64
     - Modulus word of the next add chain step, zero outside the execute phase
   * - ``addend_r``
     - 64
     - Second operand of the next add chain sum step, taken a cycle ahead
   * - ``head_r``
     - 32
     - Accumulator head word of the next product, taken a cycle ahead from
       ``acc_r`` or, for the multiply-add, from ``a_r``

The multiplier forms sixteen 8 x 8 partial products, compresses them in six
carry-save levels and adds the low half of the two vectors in the same cycle. The
high half is added a quarter at a time, the lower quarter in the next cycle and the
upper quarter behind the output register, so a product leaves it four cycles after
its issue. Only the accumulator carry register takes the upper quarter, so its add
has a cycle of its own. A Montgomery multiplication (R = 2^256, modulo p or n) runs the eight iterations of the
operand-scanning method, 19 issue slots each: slots 0 to 4 and 6 to 8 issue a_j b_i,
slot 5 issues m = t_0 n' (n' = -p^-1 or -n^-1 mod 2^32) once t_0 has left the
accumulator, slot 9 folds the carry into t_8, slots 10 to 17 issue m n_j and slot 18
folds the last carry. Each product is added to the head of the accumulator with the
running carry. The head word is taken into ``head_r`` and the product's tag is
decoded into one flag for each kind a cycle ahead, so that no select sits in front of
that add. After the last product the sum, which is below twice the modulus,
moves into ``a_r``. The add chain then subtracts the modulus and keeps the difference
or the sum by a mask, so a multiplication takes 163 execute cycles whatever its
operands.

The add chain forms a + b, a - b or 2r plus the next input bit one 64-bit word a
cycle into ``a_r``, and subtracts the modulus from each word of that (or adds it
after a subtraction) one cycle behind into ``b_r``. The modulus word of each step is
taken into ``chain_k_r`` a cycle ahead, and the second operand of each sum step into
``addend_r`` with its carry in, so that neither the modulus select nor an operation
flag sits in front of an adder. A sixth cycle selects the result by a mask from the
two carries. The adders are carry-select adders over 8-bit blocks whose block
carries come from a prefix tree. The reduction of {``src2``, ``src1``} modulo p - 1
or n - 1 runs 256 such steps, one input bit each from ``acc_r``, and needs the high
half below the modulus. The multiply-add forms the 64-bit row of its third source
times n or n - 1 plus {``src2``, ``src1``} in 32 issue slots into {``b_r``,
``a_r``}.

Program
~~~~~~~

The program is generated. ``rtl/pka/pka_program.py`` holds the instruction set, the
program and an interpreter that runs the table on Python integers. Run
``python3 rtl/pka/pka_program.py --write`` after you change the program, and commit
the table with it. ``--check N`` runs each command N times against the model with
random inputs, checks every code, the output, the retry flag and the signature, and
runs the fault deposits of each check and both retry cases. ``--report`` prints the
element map and the cycles, and ``--listing`` prints every instruction.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Meaning
   * - ``op``
     - 4
     - Operation (``pka_op_e``)
   * - ``modulus``
     - 1
     - p or n
   * - ``dst``, ``src1``, ``src2``
     - 6 each
     - Elements. A 512-bit result goes to ``dst`` and ``dst`` + 1
   * - ``aux``
     - 6
     - Third source (row 0 only), constant, check code or loop kind
   * - ``shift``, ``record``
     - 1 each
     - Take the next scalar bit into the mask, shift the mask into the executed
       scalar
   * - ``loop_end``, ``exp_bit``
     - 1 each
     - End of the loop body, run only on a one bit of p - 2 or n - 2
   * - ``key_only``, ``sign_only``
     - 1 each
     - Run in one command only
   * - ``merge``, ``retry``, ``less``
     - 1 each
     - Keep a bad code bad, zero test sets the retry flag, multiply-add by the
       modulus minus one

Each instruction takes a fetch cycle, which registers the program word, a decode
cycle, its loads and one more cycle for the last read, its execute cycles and its
stores. A skipped instruction takes its fetch and decode cycles only. Whether an instruction is skipped depends on the command and on the public
exponents, never on a computed value, and no RAM address depends on data.

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 14 14

   * - Operation
     - Rows loaded
     - Execute
     - Rows stored
     - Cycles
   * - ``MUL``
     - 8
     - 163
     - 4
     - 178
   * - ``ADD``, ``SUB``
     - 8
     - 6
     - 4
     - 21
   * - ``SEL``
     - 8
     - 1
     - 4
     - 16
   * - ``RED``
     - 8
     - 1,536
     - 4
     - 1,551
   * - ``MAD``
     - 9
     - 36
     - 8
     - 56
   * - ``CMP``, ``SCALAR``, ``OUT``
     - 8
     - 1
     - 0
     - 12
   * - ``TST``
     - 4
     - 1
     - 0
     - 8
   * - ``CONST``
     - 0
     - 1
     - 4
     - 7
   * - ``EXEC``, ``OUTGET``
     - 0
     - 1
     - 8
     - 11
   * - ``CODE``, ``LOOP``, ``END``
     - 0
     - 1
     - 0
     - 3

The program runs in this order. The ladder takes the 320 bits of k' most significant
first from R0 = (0 : lambda : 0) and R1 = (lambda x_G : lambda y_G : lambda) in
Montgomery form. A step selects T = R1 or R0 by the bit, doubles T with Algorithm 6
and adds R0 and R1 with Algorithm 4 of Renes, Costello and Batina, "Complete addition
formulas for prime order elliptic curves" (2016), and selects the new R0 and R1 from
the double and the sum. Inversions use Fermat's theorem by square and multiply over
the public exponent.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Instructions
     - Work
   * - 0 to 8
     - Constants
   * - 9 to 15
     - d_1 and d_2 from c_d + rho (n - 1), compared (``CK_D``)
   * - 16 to 21
     - k_1 and k_2, compared (``CK_K``)
   * - 22 to 26
     - k_1 + m n and k_2 + m n (d for ``ATTEST_KEY``), the first into ``scalar_r``
   * - 27 to 43
     - lambda, the base point check (``CK_BASE``), the start points
   * - 44 to 130
     - Ladder, 320 steps of 6,000 cycles
   * - 131 to 196
     - ``CK_Z``, ``CK_CURVE``, ``CK_LADDER`` and ``CK_SCALAR``
   * - 197 to 204
     - Z^-1 and the affine x and y
   * - 205 to 217
     - Wipe of the ladder points, Z^-1, the executed scalar rows and both copies of
       k' (d')
   * - 218 to 252
     - ``ATTEST_SIGN``: r, s_1 and s_2 (``CK_S``)
   * - 253 to 288
     - Wipe of every other element that the output does not need
   * - 289 to 301
     - ``ATTEST_KEY``: output register loaded with (x, y), read back and checked on
       the curve (``CK_OUT``)
   * - 302 to 305
     - ``ATTEST_SIGN``: output register loaded with (r, s_1) and compared with the r
       and s_2 rows (``CK_OUT``)

.. list-table::
   :header-rows: 1
   :widths: 30 20

   * - Command
     - ``PKA_RUN`` cycles
   * - ``ATTEST_KEY``
     - 2,002,439
   * - ``ATTEST_SIGN``
     - 2,162,362

The count runs from the edge that takes ``i_start`` to the edge that first sees
``o_done``, for every input.

Output wipe
~~~~~~~~~~~

Before its ``OUT`` instruction the program writes zero to every element that held a
secret, with ``CONST`` instructions in a fixed order, so that a row address upset in
the output register's load can bring in only a zero row or a public one. The
ladder points, Z^-1, ``T`` and the copies of k' are wiped as soon as the affine result
is formed. The second part wipes the entropy rows, c_d, c_k, d, k, lambda, e and the
temporaries. At the ``OUT`` instruction only these elements can be non-zero:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Command
     - Elements
   * - Both
     - The constants (elements 15 to 23)
   * - ``ATTEST_KEY``
     - x and y of Q (``DX``, ``DY``)
   * - ``ATTEST_SIGN``
     - r, s_1 and s_2

``ATTEST_KEY`` also wipes r, s_1 and s_2, and ``ATTEST_SIGN`` wipes the affine x and y
of R. The wipe costs 333 cycles in ``ATTEST_KEY`` and 328 in ``ATTEST_SIGN``. A
``CONST`` writes all four rows of its element, so the unused rows of m and rho are
cleared too. Rows 232 to 255 are never written by the engine. They read zero,
because the ranged wipe after an enroll, a reconstruct or an attest command clears
them (see Response wipe). The interpreter of ``--check`` fails any run in which
another element is non-zero at the ``OUT`` instruction.

Work RAM elements
~~~~~~~~~~~~~~~~~

The program uses elements 0 to 57, rows 0 to 231. The rows the other steps write are
fixed by ``igp_pka_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - Element
     - Rows
     - Contents
   * - 0
     - 0
     - m
   * - 1
     - 4 to 7
     - lambda input L
   * - 2
     - 8
     - rho
   * - 3
     - 12 to 15
     - Nonce entropy
   * - 4, 5
     - 16 to 23
     - beta_1 and beta_2 inputs
   * - 6 to 9
     - 24 to 39
     - c_d, first and second copy, 384 bits each
   * - 10
     - 40 to 43
     - e
   * - 11 to 14
     - 44 to 59
     - c_k, first and second copy
   * - 15 to 23
     - 60 to 95
     - Constants: zero, one, R mod p, R mod n, R^2 mod p, R^2 mod n, x_G, y_G and b
       in Montgomery form
   * - 26, 27
     - 104 to 111
     - d_1, d_2
   * - 28, 29
     - 112 to 119
     - k_1, k_2
   * - 30 to 33
     - 120 to 135
     - k_1 + m n, k_2 + m n
   * - 38 to 43
     - 152 to 175
     - Ladder points R0 and R1
   * - 55 to 57
     - 220 to 231
     - r, s_1, s_2

The other elements hold intermediate values.

Checks and status
~~~~~~~~~~~~~~~~~

Each check code sits behind ``igp_flop``, reads ``CODE_BAD`` after a reset, a clear,
a zeroize and at the start of ``PKA_RUN``, and is written only by the program. A
merged compare keeps a bad code bad.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Code
     - Instructions
   * - ``CK_D``
     - d_1 = d_2
   * - ``CK_K``
     - k_1 = k_2, or set good in ``ATTEST_KEY``
   * - ``CK_SCALAR``
     - ``executed_r`` = k_2 + m n (d_2 + m n), both halves
   * - ``CK_BASE``
     - y_G^2 = x_G^3 - 3 x_G + b from the constant rows
   * - ``CK_CURVE``
     - Y^2 Z = X^3 - 3 X Z^2 + b Z^3 for R0
   * - ``CK_Z``
     - Z of R0 not zero
   * - ``CK_LADDER``
     - R1 = R0 + G by cross products with the Z coordinates
   * - ``CK_S``
     - s_1 = s_2, or set good in ``ATTEST_KEY``
   * - ``CK_OUT``
     - The output register, read back into the work RAM, against the r and s_2 rows,
       or on the curve

The status of ``PKA_RUN`` is ``UNIT_CHECK`` when any code is not good, else
``UNIT_RETRY`` when r or s_2 is zero, else ``UNIT_OK``. The program end clears the
ALU and the sequencer, so at ``o_done`` only the output register, the codes and the
status hold a value. A clear or a zeroize empties every register of the engine,
these included, in one cycle.

Formal configuration
~~~~~~~~~~~~~~~~~~~~

The sequencer reads nothing from the ALU, and the ALU's outputs reach only the write
data, the codes, the retry flag and the output register. You can therefore leave the
ALU free in a proof of the control. ``igp_pka`` passes ``LADDER_COUNT`` (320) and
``EXP_COUNT`` (256) to the sequencer, and a proof can replace ``igp_pka_rom`` with a
short table of its own.

Synthesis
~~~~~~~~~

The engine is timed inside ``igp_top`` by ``make synth``, which keeps it as a unit
(``u_pka=igp_pka``) and reports its inner paths, its paths to the units it is wired
to and to the work RAM macro's pins, its layout estimate and its setup margin
against 1.25 ns. No add in the engine runs over more than 64 bits in a cycle, and no
carry runs over more than one 8-bit block, and the carries between blocks pass a
prefix tree of three levels, because the synthesis builds a carry network as a
ripple chain wherever it sees time to spare. No count compare, modulus select,
operation flag or tag decode sits in front of an adder. The multiplication flags
``move_r`` and ``mul_chain_r``, the add chain's operand ``addend_r`` and its
carries, and the accumulator's head word ``head_r`` and tag flags are set a cycle
ahead.

.. list-table:: Engine setup slack, RTL revision ``6b55f85``
   :header-rows: 1
   :widths: 40 20 20 20

   * - Figure
     - ``make synth``, slow corner
     - Release 1.4 keep list, slow corner
     - ``make synth``, fast corner
   * - Whole design by the layout estimate
     - 0.14 ns
     - 0.42 ns
     -
   * - Whole design by the ideal clock
     - 0.536 ns
     - 0.417 ns
     - 5.435 ns
   * - Worst path inside the engine, ideal clock
     - 0.705 ns
     - 0.417 ns
     - 7.470 ns
   * - Worst path inside the engine, layout estimate
     - 0.142 ns
     - no figure
     -
   * - Worst path into the engine from another unit or the work RAM macro
     - 4.048 ns
     - 5.576 ns
     - 8.886 ns
   * - Worst path out of the engine into another unit or the work RAM macro
     - 5.306 ns
     - 6.113 ns
     - 9.428 ns

The release 1.4 keep list is ``make synth SYN_UNITS="u_keccak=igp_keccak
u_keystream=igp_keystream"``, which builds the engine flat, so its layout estimate
has no figure for the engine alone. With every large unit kept, the worst inner path
by the ideal clock runs from ``a_r`` through the reduce adder into ``b_r``, and by the
layout estimate from the multiplier's output register through the accumulator add
into ``acc_r``. Built flat, the worst path runs from the tag flags through the
accumulator add into ``top_r``. The engine has 25,324 cells, 3,024 flip-flops and
356,736 um² of cell area when it is kept. Both builds meet setup at both corners,
and ``make synth`` passes.

Note that the 1.25 ns margin is not met. At medium effort the synthesis trades speed
for area up to the clock on every path that has a smaller form, so a path that is
shortened in the RTL comes out with its slack spent on smaller cells and ripple
carries. With the tag flags and the add chain operand alone, the same flow gave
2.95 ns by the ideal clock inside the kept engine, but only 0.56 ns by the layout
estimate and -0.54 ns in the flat build.

Zeroize
-------

A write to ``ZEROIZE`` or a fatal alert sets the zeroize flag in
``igp_alert_pwr``. The flag is a plain register, not an FSM state, and it drives the
vault's clear input and the vault's clock enable directly from its first cycle until
the zeroize ends. The first cycle also starts the work RAM wipe and makes the
dispatcher clear every unit and flush the command queue. The flag falls when the
wipe is over and the dispatcher is idle. The work RAM raises its wipe flag in the
cycle after the zeroize start, and the alert controller relies on it rising within
two cycles, because it takes a wipe flag that stays low for longer as a wipe that
is already over.

After the zeroize clear the dispatcher waits in its drain state ``S_Z_DRAIN`` until
no unit reports busy and then returns to ``S_IDLE``, and it reports idle to the
alert controller in ``S_IDLE`` with no unit busy. For the vault it reads
``o_fsm_busy``, the busy flag of the vault's control state alone (a derive or a root
stream), and not ``o_busy``, which adds the sideload ports from the capture of a
request to the cycle after its acknowledge. Engines that request back to back can
keep the ports busy in every cycle, and with ``o_busy`` they would hold the zeroize
for as long as they go on. The vault's clock enable keeps ``o_busy``, so its clock
runs for the ports during and after the zeroize. A request that waits, or is
acknowledged, when the zeroize ends still gets an error acknowledge with a zero key:
the acknowledge flag and key register are cleared in every zeroize cycle, the slots
are empty from the second zeroize cycle on, a waiting request is acknowledged within
four cycles of the end, and no slot can be written that soon, since a derive must
first be started and stream its nine lanes. The ``vault_zeroize`` proof shows it
(``a_inflight_error``), and ``zeroize_wiring`` that the dispatcher's vault flag is
the control state's alone while the vault's clock enable still covers the ports.
