Igil-PUF verification
=====================

The block is verified by self-checking simulation of every unit and of the whole
block, by leakage tests of the masked Keccak path, by formal proofs at small sizes,
by line, branch and cover-point coverage, and by deliberate one-line test bugs
(mutants). Expected values come from the transaction-level model in ``dv/model`` or
from an independent implementation, never from the design.

Test plan
---------

Every test runs in the simulator and in Verilator from ``make test``. Unit tests
are named by their make target (``make run-<name>``), and top-level tests start with
``top_``. The tables below give what each test checks against the transaction-level
model or its own expected values, the RTL assertions that guard the same behaviour
in every run, and the formal proofs of the section below. A proof column left empty
means that no proof covers the feature yet.

Five runs are too long for CI and have make targets of their own, outside ``make
test``. ``make pair-campaign`` flips every flip-flop bit of the decoder pair, ``make
ro-agree`` runs the RO agreement responses that ``top_ro_agree`` leaves out, and
``make keccak-leak`` runs the Keccak leakage test with ten times the runs of
``keccak_leak``, all three in Verilator only. ``make attest-long`` runs the attest
commands that the top-level attest tests leave out, and ``make pka-full`` the whole
case list of the engine's unit test, both in the simulator and in Verilator.

A top-level attest command takes about two million cycles. ``make test`` therefore
runs one or two of them in each of six tests that run in parallel
(``top_attest_key``, ``top_attest_sign``, ``top_attest_fault``,
``top_attest_fault_alu``, ``top_attest_reset`` and ``top_attest_zeroize``, the last
with two), and ``top_measure`` runs no engine at all. On RTL revision 759a03c, on the
shared 8-core machine with a load average of 8 to 16, each test with one command took
64 to 91 s in Verilator and 36 to 117 s in the simulator, ``top_attest_zeroize`` took
125 s and 43 s, and ``top_measure`` less than 6 s in each. ``make attest-long`` runs
the rest in both simulators: ``top_attest_long0`` to ``top_attest_long2``, one root
each, with the keys and signatures that the testbench guide lists. On release 2.1.1
(RTL revision 330821b) all six runs passed: 40 commands (34 attest commands and 6
MEASUREs), every status, M and ``ATTEST_OUT`` word equal to the model, and every count
the specification's constant of its opcode (198, 2,003,047 and 2,163,538 cycles).

CI (``.ci/run``) runs ``make lint``, ``make elab``, ``make test`` with the coverage
points in its Verilator builds, ``make coverage`` over those runs, ``make formal``
and ``make mutants``. ``make test`` runs all its simulator and Verilator runs as one
make graph, the longest first, so a test's two runs go on in parallel and each
Verilator run waits only for its own build. On a clean clone of the release 2.1.1
tree, with an empty home folder, on the 8-core build machine with the last two
minutes of a sign-off run beside its start, the whole run passed in 19 min 48 s:
about 1 min for set-up, lint and elab, about 11.5 min for ``make test`` (151 runs,
none failed), a few seconds for ``make coverage``, about 2 min for ``make formal``
(45 tasks) and about 6 min for ``make mutants`` (115 rows). The step times are read
from the times of the files each step writes. Release 2.1 took 19 min 37 s, release
2.0 28 min 59 s on the same machine under other loads, and release 1.4 32 min 22 s
on the otherwise idle machine.

The ``regs`` unit test is built in Verilator without C++ optimization (``-O0``),
because the C++ of its long straight-line test sequence took most of the build.
Measured with ``make vlt-regs`` while a whole ``.ci/run`` loaded the same 8-core
machine, the ``-O0`` model took 134 s to build and 125 s to run, and a model built
with the usual ``-O2`` took 304 s and 71 s, so the test is ready about two minutes
sooner.

The unit tests of the decoder path run at the block's own size, and some of them
also at the small size of the formal proofs:

.. list-table:: Unit tests of the two-level code
   :header-rows: 1
   :widths: 26 24 50

   * - Test
     - Unit
     - Size
   * - ``rmdec``, ``rmdec_small``
     - ``igp_rm_dec``
     - RM(1,6) and RM(1,4), both levels
   * - ``rsdec``, ``rsdec_small``
     - ``igp_rs_dec``
     - RS(47,39) over GF(2^6), and GF(2^4) with N = 12 and T = 2
   * - ``gmd``, ``gmd_small``, ``gmd_four``
     - ``igp_gmd``
     - RS(47,39) with five trials a level of erasure step 2, GF(2^4) with N = 12,
       T = 2 and three trials, and RS(47,39) with four trials a level
   * - ``pair``
     - ``igp_dec_pair``
     - Full size, 32 words of 47 blocks, feed indices 0 to 93
   * - ``encoder``, ``encoder_leak``
     - ``igp_encoder``
     - Nine message words, 47 blocks in two feed passes, 47 rebuild lanes
   * - ``enroll``, ``enroll_age_off``, ``enroll_ro``
     - ``igp_enroll`` (the first two with the PUF sequencer)
     - 94 words, 47 blocks, the 148-row record with its three pad rows
   * - ``helper``
     - ``igp_helper``
     - The 148-row record of 296 words in 18 INCR16 bursts and one INCR8
   * - ``keccak``, ``keccak_leak``
     - ``igp_keccak`` with ``igp_keystream``
     - ``keccak``: KDFs of the 47 response lanes and digests of the 148 record
       rows among its operations
   * - ``regs``
     - ``igp_regs`` with ``igp_alert_pwr``
     - The window schedule of seven stages

Features
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 42 22 18

   * - Feature
     - Tests and what they check
     - Assertions
     - Proofs
   * - Reset
     - ``top_reset``: an APB read started in reset completes after it, a write and a
       read whose ready cycle is the first cycle with ``i_rst_n`` low complete there in
       three cycles (the write cleared by the reset), a read whose setup phase is the
       last cycle with ``i_rst_n`` low takes four cycles, ``STATUS``
       reads its reset value in the first cycle after reset, the wipe lasts at least
       248 cycles (the 256 work RAM rows less 8) with no power request, and a reset in a fetch, in the third
       enroll readout, in a derive and 0 to 3 cycles after a LOCK push is followed
       by an access in the first cycle after reset and by commands equal to the
       model, with the lock cleared. ``top_fault``: a reset in the sixth enroll
       readout and inside a reconstruct window leaves every work RAM row zero
       before the next command, which waits in the queue and then passes.
       ``regs``: outputs quiet in reset, reset in mid-command, one wait state on the
       first access after reset.
       ``top_age_abort``: a reset in the writes of a reconstruct and of an enroll's
       third readout, each followed in the first cycle after reset by an ``AGE_CTRL``
       read, a ``STATUS`` read or a reconstruct push that sees the reset values, and
       a ``PWR_OFF`` of 2,000 written in the first cycle after reset that holds back
       the next power-up. ``top_reset_mid``: reset held low for exactly one clock
       edge in a read and in a complement write of SRAM readouts (a reconstruct
       and the second readout of an enroll) and in the dwell of a reconstruct
       (dwell 3,000), and ``top_ro_reset_mid``: the same in a gate and in a count
       read of RO reconstructs. Every output that reset quiets is checked in the
       two cycles after the edge, and in the first ``PWR_OFF`` is written with
       2,000 (after an ``RO_CTRL`` write for the RO array) and a reconstruct is
       pushed. It waits alone in the queue for the wipe, loads the model's root
       and powers up no earlier than 2,000 cycles after the acknowledge fell.
       ``top_pair_idle``: a reset at feed transfer 20 with a ``STATUS`` read in the
       first cycle after it leaves no lockstep error. ``top_reset_decode``:
       one-cycle resets at RM feed transfer 20, inside GMD trial 1, after candidate
       read 22 of the rebuild and halfway through the first permutation of the
       record digest, each landing where the test expects it (up to two more
       candidate reads, because the units take the reset one edge late), with a ``STATUS``
       read in the first cycle after reset, no port output active after the edge,
       and a reconstruct that loads the model's root. ``top_decode_abort``: a
       one-cycle reset at feed transfer 20 of each pass and halfway from each
       pass's last transfer to its level's done, with the same checks.
       ``top_mask_zero``: a one-cycle
       reset in mid-permutation of a KDF and of an HMAC leaves every Keccak share,
       cross term, keystream state bit and vault key share zero from the second
       cycle after the edge, once the internal reset has reached the units. ``keystream``: reset in mid-draw. ``enroll``: a reset
       in the writes stops every PUF access from the first reset cycle, and the
       first request after it waits for the off-time. ``puf_ro_small``: ten
       one-cycle resets, each followed by quiet outputs. ``helper``: reset in a burst.
       ``gmd``, ``rsdec`` and ``rmdec``: reset while a word is in flight.
       ``wram_macro``: reset under traffic and the wipe after it
     - ``a_quiet_in_reset``, ``a_enables_in_reset``, ``a_reset_stops``, the
       testbench's ``a_apb_reset_ready``, ``a_ahb_reset_idle``, ``a_puf_reset``
       (request, select, write enable and write data),
       ``a_ent_reset``, ``a_sl_reset`` and ``a_irq_reset``
     - ``wram_mux``, ``puf_off_time``
   * - APB4 port
     - ``regs``: reset values (``AGE_CTRL`` included), byte strobes, unprivileged
       and unmapped accesses, writes to read-only registers, partial strobes on
       ``CMD`` and ``ZEROIZE``, configuration writes while busy (``AGE_CTRL``
       included), ``INTR_TEST`` and write-1-to-clear against a set in the same
       cycle. ``top_backtoback``: partial strobes on ``CMD``, an
       unprivileged read returning zero and a read outside the map. ``regmap``: the C
       header, the package and the register table agree
     - ``a_apb_enable``, ``a_apb_stable``, ``a_ready_pulse``,
       ``a_error_with_ready``, ``a_prdata_quiet``, ``a_apb_ready_access``,
       ``a_config_stable``
     - ``apb_prdata``
   * - Commands and queues
     - ``top_backtoback``: four results fill the result queue, four commands wait
       behind it, the fifth push is refused, results pop in push order and an empty
       queue reads ``valid`` zero. ``regs``: refused opcodes and parents, full
       command and result queues, start sequences of every command from the design
       guide. ``top_backtoback`` also holds four commands behind a full result queue
       for 3,000 cycles with no PUF, entropy or AHB request. ``top_policy``: an
       enroll, a reconstruct and a derive after LOCK end with ``ERR_LOCKED``
     - ``a_no_push_full``, ``a_no_pop_empty``, ``a_count_bound``,
       ``a_pop_when_free``, ``a_push_once``, ``a_push_not_full``
     - ``queue_order``, ``apb_prdata``
   * - AHB-Lite bursts, ERROR and retry
     - ``top_enroll``: two enrolls with fixed and random wait states write the
       model's 296-word record in 18 INCR16 bursts and one INCR8, and every NVM
       write of every enroll lies inside the record. ``top_bus``: one ERROR in
       a reconstruct's read burst and in an enroll's write burst restarts the burst
       and the command passes with the model's record and key, and persistent
       ERRORs on a read and on a write burst end with ``ERR_BUS`` and the bus
       alert.
       ``helper``: the 19 bursts in order, every AHB-Lite rule on each cycle, errors
       within and one over the limit in a fetch and in a store, a limit of zero,
       store with retries, a clear during an ERROR response (no restart, no alert),
       and garbage on ``i_hrdata`` outside read beats
     - ``a_addr_stable``, ``a_wdata_stable``, ``a_seq_increment``,
       ``a_no_page_cross``, ``a_no_busy``, ``a_idle_after_error``, and the
       testbench's ``a_ahb_*`` set
     - ``ahb_mgr``
   * - PUF power handshake and readout
     - ``top_power``: an acknowledge that never rises drops the request within 8
       cycles of ``PWR_TIMEOUT``, one that never falls fails within 64 cycles of it,
       both with ``ERR_POWER`` and the power alert. ``top_age_abort``: a
       falling-acknowledge timeout after a dwell of 500. ``enroll``: the same two
       timeouts, no power-up while the acknowledge is still high, an acknowledge
       that rises again on its own after the power-down ends the readout with a
       power failure and the power alert, and a clear in a readout drops the
       request, the select, the write enable and the write data at once
     - ``a_req_after_ack_low``, ``a_settle_after_ack``, ``a_off_after_fall``,
       ``a_cs_powered``, ``a_capture_powered``, ``a_no_read_after_drop``,
       ``a_addr_range``, ``a_read_order``, ``a_timer_no_wrap``,
       ``a_clear_stops``, the testbench's ``a_puf_cs_powered``,
       ``a_puf_request_after_off`` and ``a_puf_ack_with_request``
     -
   * - Anti-aging writes and dwell
     - ``enroll`` runs the PUF sequencer with anti-aging on and a dwell of 0 or of
       1 to 80 cycles drawn for each readout, and ``enroll_age_off`` runs the same
       test with anti-aging off. The SRAM stub checks that each word is written once
       per power-up, after its read, with the complement of the word read, that no
       word is written with anti-aging off, and that write enable and write data are
       low without a write. In every full readout the request falls H + dwell cycles
       after the last write (H as in Anti-aging writes of the interface
       specification), or in the cycle after the last read data with anti-aging
       off. ``top_age``: every write of its enrolls and of reconstructs with dwells
       of 0, 1,000 and 65,535 matches the model in address, data and order, every
       request is held for H + dwell cycles after the last write, and in every
       readout each cell spends at least as long at its complement as at its
       power-up value. A reconstruct with anti-aging off writes nothing and balances
       no cell, and the reconstructs that pass load the model's root. The SRAM
       model of every top-level test checks each write against the word read
     - ``a_write_in_phase``, ``a_wdata_zero``, ``a_write_follows_read``,
       ``a_write_complement``, ``a_write_order``, ``a_all_written``,
       ``a_no_write_disabled``, ``a_release_after_last``, ``a_release_after_dwell``,
       ``a_no_early_release``, ``a_dwell_powered``, ``a_span_bound``,
       ``a_h_bound``, ``a_hold_no_wrap``, ``a_raw_cleared``, ``a_no_overflow``, the
       testbench's ``a_puf_we_with_cs``, ``a_puf_wdata_zero`` and
       ``a_puf_write_powered``
     -
   * - Off-time
     - ``enroll``: every rise of the request against a count of its own of the
       cycles with the synchronized acknowledge and the request low, and a first
       request after reset that waits for a ``PWR_OFF`` of 1,200. ``top_age_abort``:
       a falling-acknowledge timeout, a zeroize in the writes and one in the dwell,
       each with ``PWR_OFF`` at 2,000 and an SRAM that keeps its contents for 1,500
       cycles, so the reconstruct that follows passes only if the off-time is kept.
       The SRAM model of every top-level test fails a rise inside the off-time after
       every fall of the request, whatever its cause. ``top_ack_glitch``: the PUF
       and the RO acknowledge go high by themselves for 1 to 2,000 cycles in an idle
       block, and ``top_ack_late``: they rise 520 to 1,060 cycles after the request,
       once the rising timeout has dropped it and its off-time is over. In both the
       next request rises no sooner than ``PWR_OFF`` + 2 cycles after the first
       cycle with the acknowledge low (the two-flop synchronizer), and the
       reconstruct passes. The testbench's
       ``a_puf_off_time`` and ``a_ro_off_time`` check every rise of both requests
       in every top-level test against a count of their own behind two flops
     - ``a_rise_after_off``, ``a_off_no_wrap``, the testbench's
       ``a_puf_off_time`` and ``a_ro_off_time``
     - ``puf_off_time``
   * - ``AGE_CTRL``
     - ``regs``: the reset value (enable set, dwell 0) on the register and on the
       configuration outputs, unlisted bits reading zero, each byte strobe on its own
       field, a write refused with ``PSLVERR`` while a command runs with the outputs
       held, and a write accepted in idle. ``top_age``: a write of every bit and one
       with a single byte strobe, and two writes refused during an enroll (one in
       the reads of a readout and one in the dwell of another), each read back.
       ``top_age_abort``: an ``AGE_CTRL`` read in the first cycle after reset
     - ``a_config_stable``
     - ``apb_prdata``
   * - Health tests
     - ``top_health``: an all-zero SRAM (both tests), one constant word (stuck-word
       test alone) and arrays of one-probability 0.25 or 0.75 (bias test alone) give
       ``ERR_HEALTH`` with the health alert and its interrupt, in a reconstruct or an
       enroll, and a good SRAM then passes. ``top_age``: an all-zero reconstruct and
       a stuck-word enroll with anti-aging on, the failing reconstruct readouts taking
       as long from first read to last write as passing ones. ``enroll``: a
       constant readout (stuck words only) and a sparse readout (bias) against the
       model's verdict
     -
     -
   * - Enrollment and record
     - ``top_enroll``: the record in NVM equals the model's bit for bit, with the
       model's entropy count and 16 power-ups, and no key is loaded. ``enroll``, at
       94 words: the five count rows, two tie words, offset row and two class rows
       of every RM(1,6) block against the model, written in place, one lane per
       block, the three zero pad rows written before the majority pass ends, and the
       store-mode shares recombining to the raw words and masking nearly every word,
       also after a seed of two zero words. ``helper``: the digest lanes of the
       148-row record and its SHA3-256 in nine blocks against the model, and a set
       pad word that reaches the digest
     - ``a_word_order``, ``a_record_below_frontier``, ``a_count_rows``,
       ``a_store_rows``
     -
   * - Decoding
     - ``rmdec`` (RM(1,6)) and ``rmdec_small`` (RM(1,4)): the level-1 index and
       margin and the level-2 bit and reliability of every block against the model,
       whole decodes of both levels back to back, the fixed latency and block
       spacing of each level, random gaps, clears and resets. ``rsdec`` (RS(47,39)
       over GF(2^6)) and ``rsdec_small`` (GF(2^4), N = 12, T = 2): candidate word,
       Lambda and Omega against the model, errors and erasures inside the radius at
       every erasure count and exactly at it, words beyond it, miscorrection, and
       binary words whose candidates are binary or not, with the binary flag.
       ``gmd`` (five trials a level) and ``gmd_small`` (GF(2^4), three trials): both
       decoded words and the pass flag of every trial of both levels against the
       model, a first pass at every trial of each level with 2 tau + delta = 2T,
       level-2 words refused by the binary check in every erasure trial, level-2
       words beyond every trial, ranking ties, clears and resets at every point of a
       decode and noisy words through the model's two-level decoder. ``gmd_four``
       runs four trials a level, a build in which level 1 can fail. ``model``:
       GF(2^6) and RS(47,39) against ``galois`` and ``reedsolo``, the level-2 code
       against the shortened BCH(63,39), both GMD levels at every trial boundary,
       a level-2 failure and a wrong index corrected at level 1
     - ``a_fixed_latency``, ``a_sym_spacing``, ``a_sorted``,
       ``a_decoder_done_in_run``, ``a_erasure_count``
     -
   * - Decoder pair
     - ``pair``: 32 received words from the two-level model, 16 at a mean p_b of
       0.15 and 16 at 0.22. Six of each error rate come from the noise alone. In
       the other ten, chosen blocks are pulled toward another index or have their
       sign flipped, so that level-1 trials 1 to 4 or level-2 trials 1 to 4 decide,
       level 2 fails, or the word decodes wrongly. Each word is decoded from a
       clear through a GMD start, the 47 transfers of the level-1 pass, the 47 of
       the level-2 pass held until the level-1 done (feed indices 0 to 93, with
       random gaps), 47 candidate reads of both decoded words at the rebuild's
       spacing and a closing clear, with both decoder clocks gated as in the block.
       Copy A's symbols, bits, margins and reliabilities, the pass pulse, the trial
       pass flags of both levels, the failure flag and both decoded words equal the
       model's, the lockstep error stays low, and each decoder clock is requested
       while either copy of its side is busy, in the faulted runs too. In the fault-free decodes each
       request must also be low in every idle cycle. The test then deposits copy
       A's GMD done in the pauses between candidate reads and runs the fault
       campaign described below, and ``make pair-campaign`` runs it over every bit
     - ``a_flag_sticky``, ``a_flag_reset_only``, ``a_flag_on_difference``,
       ``a_copy_b_feed``, ``a_copy_b_gmd``, ``a_rm_out_delay``,
       ``a_gmd_out_delay``, the ``a_*_req_*`` clock request assertions, and the
       testbench's ``a_no_error_without_fault``, ``a_cleared_by_reset_only`` and
       ``a_no_fsm_error_without_fault``
     - ``pair_lockstep``, ``ct_pair``
   * - Encoder feed index and candidate reads
     - ``encoder``: the feed index is 47 x pass + block at every transfer, 0 to 93
       over both passes, no level-2 block comes before the level-1 done, and
       ``o_cand_read`` pulses once per block, in block order and only in the
       rebuild. The testbench drives noise on the candidate inputs in every cycle
       without a read, so a block taken without its read corrupts a lane.
       ``top_pair_fault``: the index of the offered block set in the encoder's feed
       register to that of the block before it (a repeated transfer) or after it (a
       skipped one), inside each pass and across the pass boundary
     - ``a_feed_index_range``, ``a_level2_after_done``, ``a_cand_read_rebuild``,
       ``a_index_checked`` of the feed checks, and ``a_clear_after_reads`` and
       ``a_pass_after_last`` in ``igp_top``
     -
   * - Helper tag compares
     - ``helper``: the tag code reads ``CODE_GOOD`` on a matching tag and
       ``CODE_BAD`` with one bit off in row 0, in rows 1 to 3 and in the last tag
       bit, in every cycle from the start of a check to its done, and after reset
       and clear. With one compare forced (the equality accumulator low, the
       difference accumulator high, or the difference compare low on a wrong tag)
       the code reads ``2'b00`` or ``2'b11``
     - ``a_promote_codes_good`` of the dispatcher
     -
   * - Reconstruct, tag and keys
     - ``top_reconstruct``: enroll, reconstruct and a derive for every port and
       through a non-exportable parent, each key fetched by its engine and equal to
       the model's. ``top_agree``: 500 responses at mean p_b 0.22 and 250 drifted
       ones (mean p_b 0.30) give the model's status, pass flags of both levels,
       vault state and derived key for each, with the specification's window for
       every response. ``top_gc_agree``: errors placed in the SRAM and RO models
       reach every trial of both levels, a wrong level-1 word and a level-2
       failure, each as the model predicts. ``top_window``: a readout of another
       device ends with ``ERR_DECODE``. ``encoder``: both level codewords of
       random, zero and all-ones message words and the 47 rebuild lanes against the
       model. ``model``: SHA3-256, SHAKE256 and HMAC-SHA3-256 against ``hashlib`` and
       ``cryptography``
     - ``a_key_dest_root``, ``a_key_dest_slot``, ``a_key_quiet``,
       ``a_key_with_done``
     -
   * - Masked Keccak unit
     - ``keccak``: 64 digests, KDFs, HMACs and derives against ``hashlib``, Python's
       ``hmac`` and ``cryptography``, with every secret lane split into two random
       shares and the public clients' share B zero. The keystream generator runs
       beside the unit as in the block, with random seeds and reseeds. Every
       permutation takes 144 cycles (24 rounds of 6), a KDF of the 47 response
       lanes fills four rate blocks, the digest of the 148 record rows nine, and an
       HMAC takes 622 cycles. The key shares are zero outside the key pulse, and
       both state shares and both cross terms are zero after every end, clear and
       reset. ``keccak_leak`` and ``make keccak-leak``: see Leakage tests.
       ``top_reconstruct``, ``top_wipe``, ``top_mask_zero`` and ``top_derive_seed``
       (``+mask_watch``): both state shares and both cross terms are zero in the
       cycle after every KDF done
     - ``a_perm_length``, ``a_rand_in_form``, ``a_cross_quiet``, ``a_chi_shares``,
       ``a_clear_state``, ``a_clear_registers``, ``a_kc_start_seeded``,
       ``a_lane_while_stepping``, ``a_busy_steps``
     - ``keccak_chi``, ``key_cone``
   * - Keystream generator
     - ``keystream``: 8 seeds of 160 steps each against a Trivium reference written
       from the equations of the specification, which is checked bit for bit
       against a 64-step unrolled form of itself (not against published vectors).
       Stalls of the entropy port, among them an acknowledge withheld for 400
       cycles, clears in mid-draw and in the warm-up, reset in mid-draw and
       reseeds. Each seed draws exactly 6 words, the state after the warm-up equals
       the reference, the seed done comes 18 cycles after the last word, the
       outputs stay frozen in every cycle without a step and read zero after a
       clear. ``top_derive_seed``: a refused derive draws no seed word and an
       accepted one draws 6, and the generator state at the seed done of a
       reconstruct and of two derives equals the model's. An acknowledge withheld
       for 3,000 cycles in the seed draws of an enroll, a reconstruct and a derive
       holds the command with no result, NVM beat, power-up or Keccak lane, and the
       command then ends with the model's result. A zeroize in the hold ends the
       command without a result. ``+mask_watch``: a live keystream changes only
       after a busy cycle of the Keccak unit or of the generator
     - ``a_draw_no_step``, ``a_warm_one_step``, ``a_seed_done_pulse``,
       ``a_clear_zeroes``, ``a_req_in_draw``, ``a_seed_words``, ``a_onehot``, and
       in ``igp_top`` ``a_keystream_frozen``, ``a_keystream_cleared`` and
       ``a_idle_unseeded``
     - ``key_cone``
   * - Keystream check
     - ``top_keystream``: a zero generator state and a dropped seeded flag, each
       written in a busy Keccak cycle of an enroll, a reconstruct window (in its
       digest, its KDF and its HMAC) and a derive. Outside the window the cause and the fatal alert come by the fourth
       cycle, with ``keystream`` the only fatal cause, and the command ends without
       a result. In the window the result is ``ERR_FAULT`` at ``WINDOW_CYCLES``
       with the ``fault`` and ``keystream`` causes. Each fault empties the vault and
       refuses commands until reset, and a reconstruct after the reset loads the
       model's root. The same writes in a reconstruct readout stay quiet until the
       first busy cycle inside the window, and in an idle block they raise nothing.
       ``top_keystream_end``: the same writes in the last two busy cycles of a
       derive. A fault in the last one posts ``OK`` and lets only the post cycle's
       acknowledge carry the model's key, and one in the cycle before posts nothing
       and lets no key out
     - ``a_busy_steps`` and ``a_kc_start_seeded`` in ``igp_top``
     -
   * - Lane refresh
     - ``encoder``: both lane registers carry the model's shares under the refresh
       word the testbench drives, fresh for every lane. ``enroll`` and
       ``enroll_ro``: the two lane shares give the model's response, with share B
       the driven word. ``encoder_leak``, ``top_derive_leak`` and
       ``top_derive_refresh``: see Leakage tests. ``top_wipe``: the lane registers of the encoder and the enrollment
       engine are among the registers of the response wipe
     - ``a_lane_load_fresh`` of the encoder, the enrollment engine and the vault,
       ``a_public_lane_b``
     - ``key_cone``
   * - Derive and sideload
     - ``top_policy``: the derive order of checks, every outcome on every port
       (key, empty slot, non-exportable slot, slot of another port) with the
       sideload alert for each error, all four engines at once and in a 200-cycle
       loop with the round-robin order and the spacing of every acknowledge, and a
       slot replaced while an engine fetches it, each acknowledge carrying the old
       or the new key. ``top_zeroize``: every engine requests during a zeroize and
       gets an error acknowledge, and ``top_zeroize_sideload`` keeps some request
       pending through a whole zeroize on two and on four ports, each one answered
       with an error. ``top_derive_seed``: derives from the root and from
       a non-exportable slot give the model's keys on their ports
     - ``a_one_ack``, ``a_key_on_ack``, ``a_ack_had_req``, ``a_ack_port``,
       ``a_pending_or_ack``, ``a_key_only_on_ack``, the testbench's ``a_sl_*`` set
     - ``sideload_arb``
   * - Zeroize
     - ``top_zeroize``: in idle with four slots filled, in mid-decode with three
       results and four queued commands
       (vault empty within 64 cycles, ``DISCARDED`` 5, result queue kept), in an
       enroll write burst (the burst ends with zero data), in a fetch read burst,
       and a sweep of zeroizes a few cycles before a derive writes its slot.
       ``top_zeroize_steps``: a zeroize in each step of an enroll and of a
       reconstruct, at 21 points across the timed window, and around the result of
       a derive with a second derive queued. ``top_decode_abort``: a zeroize at feed
       transfer 20 of each pass and halfway from each pass's last transfer to its
       level's done, with ``zeroize_busy`` read in the first cycle after the
       ``ZEROIZE`` write, no result, an empty vault and a reconstruct after it that
       loads the model's root.
       ``top_zeroize_sideload``: engines on ports 1 and 3, then on all four ports,
       request their exportable slots again in the second cycle after every
       acknowledge, from 20 cycles before a ``ZEROIZE`` write until 2,000 cycles
       past the bound on its end. Every acknowledge from cycle 2 of the zeroize on
       is an error, ``zeroize_busy`` reads as clear from cycle 260 and not before,
       ``zeroize_done`` raises ``o_irq`` in cycle 260, and a RECONSTRUCT pushed under
       the traffic is accepted and loads the model's root.
       ``regs``: a second request ignored, a zeroize inside the timed window, a
       zeroize in each enroll and reconstruct step and in a derive (no later step
       starts, no result, ``DISCARDED`` 1), a sweep of zeroizes across the start of
       a queued derive, and a late, long wipe. ``top_age_abort``: a zeroize after the
       write of word 2 and one in a dwell of 3,000, each with the PUF port quiet from
       cycle 3 of the ``ZEROIZE`` write on and a reconstruct after it that loads the
       model's root. ``top_fault``: a fatal alert starts a zeroize.
       ``top_mask_zero``: a zeroize in mid-permutation of a reconstruct's KDF and
       of its HMAC, with the Keccak state shares and the vault key shares live when
       it comes, leaves every Keccak share, cross term, keystream state bit and vault
       key share zero within 64 cycles of the ``ZEROIZE`` write (2 cycles in the
       runs), and a reconstruct then loads the model's root
     - ``a_zeroize_clears``, ``a_zeroize_stays_empty``, ``a_zeroize_only_empties``,
       ``a_zeroize_shares``,
       ``a_no_start_in_zeroize``, ``a_end_after_wipe``, ``a_enables_in_zeroize``,
       ``a_clear_stops``
     - ``vault_zeroize``, ``zeroize_wiring``
   * - Response wipe
     - ``top_wipe``: in an enroll and in reconstructs that pass and fail their tag,
       every register that holds the response (the PUF write data register
       included) and every share or count row reads zero from the specification's
       bound on, the lane share registers of the encoder and the enrollment engine
       included. ``top_window_done``: the same bounds in every run that stops or
       delays a done of the KDF, the HMAC or the tag check, a stopped and a delayed
       rebuild done included. ``regs``: exactly one ranged wipe with the response
       clear, of rows 148 to 255 in a working enroll and of rows 148 to 241 in
       every reconstruct, before the next unit start. ``enroll``: a clear leaves no
       share, raw word or write data in the sequencer
     - ``a_busy_clear_faults``, ``a_range_once``, ``a_clear_in_time``,
       ``a_clear_with_wipe``, ``a_clear_units_idle``,
       ``a_range_in_time``, ``a_store_after_wipe``, ``a_secret_clear_in_kdf``,
       ``a_range_wipe_with_clear``, ``a_clear_zeroes``
     -
   * - No key, response bit or RO count on ``o_prdata`` or ``o_hwdata``, and no
       key or RO count on ``o_puf_wdata``
     - ``helper`` checks every store beat against the model's record, and zero
       write data after a clear. ``enroll`` and ``top_age`` check every PUF write
       against the complement of the word read. No simulation test looks for key
       bits on ``o_prdata``
     - ``a_prdata_quiet``, ``a_store_data``, ``a_write_complement``
     - ``key_cone``, ``apb_prdata``, ``helper_hwdata``
   * - Alerts and interrupt
     - ``regs``: each recoverable cause, the new-cause interrupt, a cause still set
       winning over its clear, a fatal alert that stays until reset. ``top_fault``:
       a vault state with no bit set and a differing state copy of the dispatcher or
       vault give the fatal alert within 64 cycles and an empty vault.
       ``top_health``, ``top_power`` and ``top_bus``: the recoverable alert and its
       interrupt
     - ``a_fatal_sticky``, ``a_fatal_cause_sticky``, ``a_fatal_zeroizes``,
       ``a_copies_agree``, ``a_state_onehot``
     -
   * - Lockstep alert at the ports
     - ``top_pair_fault``: inside a reconstruct window, a bit of copy A's decoded
       word flipped at the last block that the rebuild reads, a bit of copy B's at
       the next block it reads, copy B's trial pass flags flipped during the feed,
       and repeated and skipped feed transfers inside each pass and across the pass
       boundary, each after a reconstruct that fills a slot. Each posts ``ERR_FAULT`` at the constant window end with
       the fatal causes ``fault`` and ``lockstep`` and no other, with no fatal alert
       before the result and ``o_alert_fatal`` within four cycles of it, an empty
       vault within 64 cycles, error acknowledges on every port and slot and
       refused pushes. After reset a reconstruct loads the model's root.
       ``top_pair_idle``: with the decoder idle and its clocks stopped, copy B's
       failure and trial pass flags, the lowest and highest bits of the last stage
       of both compare registers and each bit of the lockstep flag raise
       ``o_alert_fatal`` by the third cycle with ``lockstep`` as the only fatal
       cause, an empty vault and no key on a port from the alert on. Copy B's
       failure flag flipped in a reconstruct's readout does the same and ends the
       command without a result. A flip of copy B's received word is overwritten by
       the next reconstruct, which loads the model's root. A flip of either copy's
       feed transfer count or of the first stage of either compare register makes
       the next reconstruct post ``ERR_FAULT`` with the lockstep cause at the
       constant window end. Zeroizes at feed transfer 20 and with the clear in the
       cycle of copy A's GMD done or in one of the two cycles after it set no cause.
       ``regs``: the lockstep flag in the first window stage gives ``ERR_FAULT`` with the
       ``fault`` and ``lockstep`` causes, outside a window it raises the fatal
       alert within two cycles of the flag with ``ALERT_CAUSE.lockstep`` alone, and
       in a reconstruct's readout it ends the command without a result
     - ``a_lockstep_cause``, ``a_lockstep_deferred``, ``a_fault_cause``,
       ``a_rm_clock_at_feed``, ``a_gmd_clock_at_done``, ``a_gmd_clock_at_read``
     - ``vault_zeroize`` (lockstep inputs free)
   * - Unit status (fail closed)
     - ``regs``: its PUF model returns the codes ``4'b0100``, ``4'b0000`` and
       ``4'b1111``, which lie outside the unit's set, in an enroll readout and a
       reconstruct readout, and its helper model returns them on the fetch,
       header, store, digest and tag check. Codes of the other unit's set and
       vault checks outside the vault's set are returned as well. Each posts
       ``ERR_FAULT``. A reconstruct clears the root, an enroll stops, a fault in the
       window keeps the window's length, and a derive starts neither the Keccak unit
       nor the vault. Each ``ERR_FAULT`` then sets the fatal cause ``fault`` within
       four cycles of the result, zeroizes, keeps the result, leaves the posting
       command out of ``DISCARDED`` and refuses later pushes. ``top_status_fault``:
       four-bit codes outside each unit's set (``4'b0000``, ``4'b1111``, ``UNIT_OK``
       with one bit lost, and codes of the other unit only) forced into the PUF
       status in reconstructs and in an enroll readout, and into the helper status
       in a record fetch, in the enroll header, digest and tag steps and in a
       reconstruct's digest, with 0 to 3 derives queued behind. Each gives
       ``ERR_FAULT`` with no root key and no NVM write, ``o_alert_fatal`` within
       four cycles of ``RESULT`` showing it, ``ALERT_CAUSE`` bit 18, an empty vault,
       ``DISCARDED`` equal to the queued derives, every kind of push refused and an
       error acknowledge for every slot, and every window of the test has the
       specification's length. After a reset the next reconstruct passes. ``top_status_flip``:
       every bit of the PUF status register flipped in the done cycle of a
       reconstruct readout, every bit of the helper status register in the done
       cycles of the fetch, the digest and the tag check, and one bit in each done
       cycle of an enroll's seventh readout, header, digest, tag write and store.
       Each posts ``ERR_FAULT`` with the ``fault`` cause alone, the digest and tag
       check faults at a window of the specification's length
     - ``a_puf_fault_posted``, ``a_helper_fault_posted``, ``a_read_fail_clears``,
       ``a_window_fault_no_promote``, ``a_derive_fault_no_start``,
       ``a_result_defined``, ``a_puf_status_known`` and ``a_hlp_status_known``
       (held off while a test forces or flips a code)
     -
   * - Timed window
     - ``top_window``: one window length for ``OK``, ``ERR_DECODE`` and ``ERR_TAG``
       with engines and APB reads busy inside one window, equal to
       ``WINDOW_CYCLES`` (3,468) and at most 6,000 cycles, no entropy inside, and
       the same length for RO reconstructs. Every reconstruct of every top-level
       test is held to the same length.
       ``regs``: a window of ``WINDOW_CYCLES`` - 3 cycles from the fetch done for
       ``OK``, ``ERR_DECODE`` and ``ERR_TAG`` from the responder, and for every
       ``ERR_FAULT`` of the window check below. ``encoder`` and ``helper``:
       schedules that depend on no data. The decoder pair, window and status fault
       tests hold every window to 3,468 cycles, except the runs of
       ``top_window_count``, whose upset moves the window's end
     - ``a_window_decode``, ``a_window_kdf``, ``a_window_hmac``,
       ``a_window_check``, ``a_window_post``, ``a_count_in_window``, and the
       ``a_*_schedule`` assertions of the RM decoder, RS decoder and GMD sequencer
     - ``ct_rmdec``, ``ct_rsdec``, ``ct_gmd``, ``ct_pair``
   * - Window check
     - ``regs``: the behavioural units end each of the seven stages at its
       scheduled count. ``ERR_FAULT`` at the same window length, a fatal alert
       within four cycles of the result and idle units after the clean step follow
       for the level-1 pass one cycle late and one early, the level-1 GMD one cycle
       early, the digest one cycle after the level-1 done, the level-2 pass one
       cycle late, the level-2 GMD one cycle late and one early, the HMAC one cycle
       late, the KDF one cycle early and the tag check five cycles early, for a
       missing pass pulse, level-1 done, digest Keccak done, feed done, GMD done,
       Keccak done of the KDF or of the HMAC and tag check done, for a late
       level-2 GMD with a GMD failure and a bad tag, for the tag code at ``2'b00``
       and ``2'b11`` (also with a GMD failure), and for the schedule and window
       fault codes upset to ``2'b00`` and ``2'b11``.
       ``top_window_code``: the tag, window fault and schedule codes, each forced
       to ``2'b00`` and to ``2'b11`` from the end of the KDF until the result, on a
       good record and on one with a flipped tag bit, each after a reconstruct that
       fills a slot. ``top_window_done``: each done of the seven stages stopped, and
       each delayed to one and to five cycles after the last done of its stage in
       a reference run (the pass pulse, the level-1 done with the digest's helper
       and Keccak dones, the encoder done of the level-2 pass, the GMD done, the
       rebuild's and the KDF's dones, the HMAC's Keccak done and the tag check's
       helper done). Both top-level tests expect
       ``ERR_FAULT`` with the ``fault`` cause alone at a window of 3,468 cycles,
       and a reconstruct after the reset that loads the model's root.
       ``top_window_count``: each of the 12 bits of the window count flipped once,
       and bits 0 and 11 twice more (16 runs) in all seven stages, on a record that
       passes its tag. Every run posts ``ERR_FAULT``, and every window has the
       specification's length for its upset, from 1,420 cycles (bit 11 set in the
       level-1 pass) to 5,516 (bit 11 cleared in the tag check), a count pushed
       past the end count of 3,463 included. ``regs``: an upset of every count bit,
       and exactly one response clear in a reconstruct whose rebuild done comes on
       time, 100 cycles early, never or after the KDF's done, the last two ending
       with ``ERR_FAULT``
     - ``a_one_stage``, ``a_promote_codes_good``, ``a_window_left_at_end``,
       ``a_window_posts_at_end``, ``a_window_fault_no_promote``,
       ``a_post_no_done``
     -
   * - RO measurements
     - ``puf_ro`` and ``puf_ro_small`` run the RO front end alone against an array
       stub and a protocol checker in the testbench, with expected words, classes,
       tie use and health flags computed in the testbench: spread, close, equal,
       dead and saturated counts at e = 10, 11 and 12, the class 0 limit over and
       at its value, counts on the window edges, unordered and zero thresholds,
       long word and tie-word stalls, a power dip and 13 clears. ``top_ro_abort``:
       the RO port quiet from cycle 3 of a ZEROIZE write and from the first reset
       cycle, the RO off-time before the next power-up. ``top_ro_cover``: the same
       for a zeroize in the stop wait and in the gap between two enroll
       measurements, and a reset in the stop wait, the count reads and that gap,
       each abort point checked at the port. The RO array model of the
       top-level testbench flags a read before the stop time or while unpowered,
       run and read together, a group select that moves, a pair read twice or out
       of order and a measurement not read in full
     - ``a_run_length``, ``a_read_measured``, ``a_read_powered``,
       ``a_read_order``, ``a_reads_complete``, ``a_group_stable``, ``a_idle_zero``
       and the other assertions of ``igp_puf_ro``
     - ``ro_meas``
   * - RO enroll and reconstruct
     - ``top_ro``: an enroll at e = 10 whose record, with its tie bits in entropy
       order, equals the model's, reconstructs at e = 10, 11 and 12 from that record,
       SRAM and RO commands alternating with every key checked, a record of either
       source reconstructed with the other selected (``ERR_HEADER`` before the
       window), RO register writes during a command and out-of-range gate writes
       refused, an RO acknowledge that never comes. ``top_ro_health``: a dead
       oscillator, a saturated counter, an all-equal array with noise on and a
       healthy device with the class 0 limit lowered below its class 0 count each
       end the enroll with ``ERR_HEALTH``. ``top_ro_cover``: RO reconstructs that
       fail the bias test alone and the stuck-word test alone, and an RO
       acknowledge that stays high after the request falls (``ERR_POWER``).
       ``enroll_ro``: the RO accumulate and
       majority passes of the enrollment engine against the model's record rows
       and lanes. ``regs``: the RO registers and the RO enroll sequence.
       ``helper``: the header written and checked per source. ``top_ro_agree``:
       devices at lambda 0.8273 and 0.0378, and a noisy device enrolled at 0.0378
       and reconstructed at 1.10, give the model's record, compare words, status,
       pass flags of both levels, vault and derived key for every response, with
       one window length (see Window and agreement)
     - ``a_ro_one_readout``, ``a_gate_range``, ``a_source_stable`` and the RO
       assertions of ``igp_enroll``
     - ``apb_prdata`` (gate refusal)
   * - Work RAM and clock gates
     - ``wram_macro``: every client, wipe requests in traffic and read data kept
       through a wipe, on a model of the SRAM macro's pins. ``idle``: fewer than 5%
       of flops toggle over 10,000 idle cycles. In release 1.4 ``make
       py-idle_power`` counted no toggle in any of the 32,485 flop bits, the 2,321
       of the keystream generator included (2,317 in synthesis, and the 4-bit
       counter ``taken_r`` of its assertions). With the PUF sequencer's acknowledge
       synchronizers and off-time checks on the ungated clock it counted no toggle
       in any of 31,455 flop bits. ``enroll`` runs the PUF sequencer
       behind a clock gate that its clock request keeps open through the off-time.
       ``top_pair_idle``, ``top_reconstruct`` and ``top_window``: the RM and GMD
       gate enables are low after every decode until the next command
     - ``a_gnt_onehot``, ``a_gnt_to_req``, ``a_no_gnt_wipe``, ``a_wipe_step``
     - ``wram_mux``
   * - Measurement register
     - ``top_measure``: MEASUREs with a random, a zero and an all-ones label, each
       M read back in ``MEASURE0`` to ``MEASURE7`` and equal to the model's, one
       whose seed draw waits 300 cycles for an acknowledge with the Keccak unit
       idle, a zeroize in a MEASURE's Keccak operation and one in idle that both
       keep M, MEASURE after LOCK refused with ``ERR_LOCKED``, no entropy drawn and
       M unchanged, and a reset and a one-cycle reset in a MEASURE that clear M
       (read in the first cycle after the edge that allows an access) and the lock,
       after which M extends from zero again
     -
     -
   * - Attest commands
     - ``top_measure``: ATTEST_KEY and ATTEST_SIGN without a root, after reset,
       after a zeroize and after LOCK, each ``ERR_NO_ROOT`` with no entropy drawn.
       ``top_attest_key``: after a reconstruct, a MEASURE, a derive and LOCK,
       ATTEST_KEY with the acknowledge of its sixth engine word withheld for 300
       cycles and ``ATTEST_OUT`` read every 24 to 47 cycles while it runs, then a
       refused MEASURE that leaves M and ``ATTEST_OUT`` and the derived slot still
       served.
       ``top_attest_sign``: after LOCK, ATTEST_SIGN with M zero and a digest whose
       e is at least n, its seed draw held for 300 cycles. ``top_attest_zeroize``:
       an ATTEST_KEY, a MEASURE that leaves ``ATTEST_OUT``, then a zeroize at
       ladder step 3 of an ATTEST_SIGN, with
       ``zeroize_busy``, zero engine registers and a zero ``ATTEST_OUT0`` read right
       after the write, M kept, ``ERR_NO_ROOT`` before a new reconstruct and the
       model's signature after it. ``top_attest_reset``: a one-cycle reset at
       ladder step 3, ``MEASURE0`` zero in the first cycle after the edge that
       allows an access, and the model's signature with M zero after a new
       reconstruct. In every attest command of every test the status, the
       entropy words, M and all 16 ``ATTEST_OUT`` words equal the model's,
       ``ATTEST_OUT`` reads zero while the command runs and the result's
       value from the cycle ``RESULT`` shows it, the engine's work RAM rows, the
       RAM's read data register and the engine's registers read zero at the result,
       the engine's clock gate is closed 16 cycles after it, and the count from the
       last entropy word to the result equals the specification's constant of its
       opcode and is the same in every command of the run. ``idle``: the engine's
       flop bits are among those counted, and the count fails when the engine has
       none. On RTL revision 759a03c ``make py-idle_power`` counted no toggle in any
       of the 31,204 flop bits, the 2,915 of the engine included. ``make
       attest-long``: see above
     - the engine's ``a_wram_gnt``, ``a_lane_held``, ``a_out_source`` and
       ``a_wipe_clears``
     -
   * - Attest engine checks at the top level
     - ``top_attest_fault``: an ATTEST_SIGN with a bit flipped in the second d, the
       first k, R0's X after ladder step 3 and the first s. ``top_attest_fault_alu``:
       an ATTEST_KEY with a bit flipped in the base point's x, three bits of an ALU
       operand in a multiplication after ladder step 3, and R0's Z cleared before
       its check. Each posts ``ERR_FAULT`` at the constant count, every check that
       a deposit hits holds ``CODE_BAD`` at the engine's done and every other
       listed one ``CODE_GOOD``, ``o_alert_fatal`` rises within four cycles of the
       result with ``fault`` the only fatal cause, ``ATTEST_OUT`` reads zero, M is
       kept, every later push is refused, and after the reset M reads zero and a
       reconstruct and a derive work
     -
     -

Reset may be held low for a single clock edge, and ``top_reset_mid``,
``top_ro_reset_mid``, ``top_reset_decode``, ``top_mask_zero`` and ``puf_ro_small`` do
so. An assertion that spans a clock edge must then take ``i_rst_n`` into its
antecedent as well as into ``disable iff``, because at that edge reset has already
risen when the attempt starts while the antecedent still samples the state before
reset. In release 1.3 the assertions of the PUF sequencer, the encoder, the helper
with its bus manager and record reader, the register file, the alert controller and
the top level had this form. In release 1.4 the rest of them were given it, in the
common units, the GMD sequencer, the RM and RS decoders, the decoder pair, the Keccak
unit, the enrollment engine, the encoder, the vault, the register file and the alert
controller, and the keystream generator has it from its first version. A scan of
every RTL assertion for this form then found 24 more that spanned an edge without
reset in their antecedent, in the RS encoder, the bus manager, the PUF sequencer,
the SRAM and RO front ends and the power handshake, and they were given it too. Those
that look back with ``$past``, ``$rose`` or ``$fell`` take ``$past(i_rst_n)`` into
their antecedent, as the GMD sequencer's and the decoder pair's already did.

Corner cases of the requirements
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Case
     - Tests
     - Cover points
   * - Exactly 2 tau + delta = 8 at a trial boundary, at each level
     - ``gmd`` decodes such words at every trial of both levels. ``top_gc_agree``
       passes first at each trial of each level with 2 tau + delta = 8 at the
       passing trial, with erased symbols that are all wrong and, at trials 3 and
       4, with two right ones among them
     - ``gmd_limit_cg``
   * - A block whose index is wrong, corrected at level 1, with the other sign at
       the wrong index
     - ``top_gc_agree``, where the sign at the received index would move the
       level-2 first pass
     - ``gmd_level2_cg``
   * - Every level-2 trial without a binary codeword
     - ``top_gc_agree``: trial 0 fails its syndromes and trials 1 to 4 give
       non-binary codewords. A trial 0 with a non-binary codeword cannot occur,
       as the known issues explain
     - ``gmd_level2_cg``, ``decode_cg``
   * - A feed transfer repeated or skipped across the pass boundary
     - ``top_pair_fault``: ``ERR_FAULT`` with the lockstep cause at the window's end
     -
   * - A single flipped helper-data bit
     - ``top_flip`` flips one offset, class, tag, header or pad bit and expects
       ``ERR_TAG`` or ``ERR_HEADER``, no root key, a refused derive and no key on
       any port, and a record of release 1.x gives ``ERR_HEADER`` before the window
       would close. ``helper`` checks a tag with one bit off in the same time as a
       matching one
     - ``status_cg``
   * - An all-zero or stuck SRAM
     - ``top_health`` and ``enroll``
     - ``c_health_both``, ``c_health_stuck``, ``c_health_bias``
   * - Zeroize in mid-decode
     - ``top_zeroize`` zeroizes 600 cycles after the last record beat,
       ``top_decode_abort`` at feed transfer 20 of each pass and halfway from each
       pass's last transfer to its level's done, and ``regs`` while the GMD
       sequencer is busy and in every other step
     - ``c_zeroize_mid_decode``, ``zeroize_cg``
   * - A power-switch acknowledge that never comes
     - ``top_power`` and ``enroll``
     - ``c_ack_never_rises``
   * - A power-down in the middle of the complement writes
     - ``top_age_abort`` zeroizes after the write of word 2 and resets in the
       writes of a reconstruct and of an enroll readout, and ``enroll`` resets in
       the writes
     - ``c_off_after_clear``, ``c_off_after_reset``
   * - A falling-acknowledge timeout after a dwell
     - ``top_age_abort`` holds the acknowledge high after a dwell of 500
     - ``c_off_after_fall_timeout``

Window and agreement
~~~~~~~~~~~~~~~~~~~~

Both SRAM tests run with ``AGE_CTRL`` at its reset value, so every readout writes
the complement back before the window opens. Every reconstruct of every top-level
test that reaches its window is held to the model's pass flags of both levels,
read at the decoder pair's ports, and to the window length of the specification,
which the case generator reads from the specification's sentence.

The noisy RO devices are enrolled at lambda 0.0378 (noise sigma 0.028 MHz) with
the reset thresholds (T1 to T3 of 123, 301 and 684) and the reset class 0 limit of
300, and every reconstruct of them runs at lambda 1.10 (noise sigma 0.814 MHz) and
gate exponent 10. The level was chosen with ``dv/top/sweep_ro_noise.py``, which
enrolls devices at the nominal noise in the model and reconstructs each at a list
of levels. Six devices (seeds 501 to 506) with 20 reconstructs each gave the
figures below, and you can repeat the sweep with::

    python3 dv/top/sweep_ro_noise.py --lambdas 1.1,1.2,1.3,1.4,1.5 \
        --seeds 501,502,503,504,505,506 --responses 20

.. list-table:: Model sweep of the reconstruct noise
   :header-rows: 1
   :widths: 20 30 50

   * - Lambda
     - Failed (``ERR_DECODE`` or ``ERR_TAG``)
     - First pass at level-1 trial 0, 1, 2, 3, 4
   * - 1.10
     - 20.8%
     - 73, 13, 7, 2, 0
   * - 1.20
     - 64.2%
     - 32, 4, 7, 0, 0
   * - 1.30
     - 95.0%
     - 6, 0, 0, 0, 0
   * - 1.40
     - 99.2%
     - 1, 0, 0, 0, 0
   * - 1.50
     - 100%
     - 0, 0, 0, 0, 0

The two-level code fails at a lower noise than the code of release 1.x, so the
reconstruct noise moved from lambda 1.70 to 1.10. The
CI device is seed 502, which at 1.10 passes at level-1 trials 1 and 3 and fails four
decodes in its eight responses. The stressed device's class 0 limit is 602 bits,
20% of 3,008.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Result in the simulator on the release 2.0 RTL
   * - ``make run-top_reconstruct``, ``make run-top_window``
     - Every window is 3,468 cycles, the length the specification gives, and
       every other check passes
   * - ``make run-top_gc_agree``
     - All 25 reconstructs agree with the model in status, pass flags of both
       levels, vault and key: 18 pass, 3 decode a wrong level-1 word and end
       ``ERR_TAG`` and 4 fail level 2 with ``ERR_DECODE``. First passes at level-1
       trials 0 to 4 in 9, 1, 1, 3 and 2 of them and at level-2 trials 0 to 4 in 9,
       1, 2, 2 and 2. Every window is 3,468 cycles
   * - ``make run-top_agree``
     - Run in Verilator with the error limit raised past the window checks: all
       750 reconstructs agree with the model in status, pass flags of both levels,
       fetched record, vault and key. 608 pass, 72 end ``ERR_TAG`` and 70
       ``ERR_DECODE``, all 142 after a wrong level-1 word. The 500 at p_b 0.22 pass
       at trial 0 of both levels, and the drifted ones with a right level-1 word
       pass first at level-1 trials 0 to 4 in 85, 8, 9, 5 and 1 cases. Every window
       is 3,468 cycles, and the run took 153 s
   * - ``make ro-agree``, in Verilator
     - The 672 RO responses that ``top_ro_agree`` leaves out, from 35 enrolled
       devices, agree with the model in all 63,168 compare words, in status, pass
       flags, fetched record, vault and key. The 90 at lambda 0.0378 and the 490 at
       0.8273 pass at level-1 trial 0. Of the 92 noisy ones, enrolled at 0.0378 and
       reconstructed at 1.10, 63, 8 and 2 pass first at level-1 trials 0, 1 and 2
       and 19 end with ``ERR_DECODE`` or ``ERR_TAG``. No response fails a health
       test, every window is 3,468 cycles, and the run passed its 49,035 checks in
       46 min 40 s of one core, on revision ``9dbb262``, the release 2.0 RTL

Leakage tests
~~~~~~~~~~~~~

The masked path is tested for leakage in a model of register toggles. A test runs
two groups of runs in a random order, one with a fixed secret and one with a random
secret, and draws every mask, refresh word and generator seed afresh in both. At
each sample point it records the toggles of a flip-flop bit or a register and
compares the two groups there with Welch's t. The design passes when no \|t\|
reaches the two-sided Bonferroni bound over all the tests of the run at a
family-wise error of 10^-3, so a design that does not leak in this model fails a run
with a probability of at most 10^-3. The Keccak test takes the bound from the normal
distribution, which its thousand runs a group allow, and the lane tests take it from
Student's t with one degree of freedom less than the runs of a group (``threshold``
in ``igp_model.stats``, whose quantiles the model tests check against printed
tables). ``keccak_leak``, ``encoder_leak`` and ``top_derive_leak`` run in ``make
test``, and ``make keccak-leak`` runs the Keccak test with 10,000 runs a group
outside it.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Test
     - Runs
     - Sample
     - Statistic
   * - ``keccak_leak``, ``make keccak-leak``
     - The Keccak unit with the keystream generator beside it. Each run clears both,
       seeds the generator from fresh entropy words, runs a KDF of the 256-bit
       secret (four lanes in two shares with a fresh mask for each lane, then the
       label and the padding, one permutation) and an HMAC under the KDF's tag key
       (the inner and outer key blocks and their permutations), 779 cycles in all
     - Every flip-flop bit of the two units in every cycle, from the start of the
       KDF to two cycles after the HMAC done
     - Welch's t of the toggle rate of each (bit, cycle). A pair that toggles in
       every run or in none is no test, and one that is constant in each group but
       differs between them fails
   * - ``encoder_leak``
     - The encoder alone, 300 rebuilds a group, a fixed response against a fresh
       random one, each with a random mask codeword and a fresh refresh word in
       every cycle. The Keccak side takes 17 lanes and then waits 144 cycles
     - The toggles of each lane register (``lane_a_r``, ``lane_b_r``) from one lane
       transfer to the next, at each of the 47 lanes (94 tests)
     - Welch's t of the centred square of the toggle count, centred on the mean of
       both groups. This is a second-order test at one register and lane position.
       Beside it, the refresh word that each lane A carries over the model's share
       must be non-zero and differ from every earlier word of the run
   * - ``top_derive_leak``
     - The whole block, 500 derives of slot 5 from slot 4, whose key the derive
       before it makes from a fixed or a random label (see the testbench guide)
     - The toggles of the vault's two lane registers up to each of the 9 lanes of
       the second derive (18 tests)
     - As in ``encoder_leak``

``dv/unit/keccak/list_leak_flops.py`` finds the flip-flops of the Keccak test from
the sources. slang gives every register written in an ``always_ff`` and Yosys counts
the flip-flop bits of each, and the two must agree. Of the 7,593 bits it lists,
``tag_r`` (224 bits) is left out by name, because it holds the plain tag, which is
public and depends on the secret by design. The testbench checks the width of every
listed register. Every fixed-secret run must also give the same key and tag, and a
run that does not is counted and fails the test once the statistics are printed.

.. list-table:: Leakage test results of release 1.4
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Result
   * - ``make run-keccak_leak``
     - 1,000 fixed and 1,069 random runs, 7,369 bits listed, 3,048,576 (bit,
       cycle) tests against a bound of 6.28. Largest \|t\| 5.77 in the simulator
       (``u_dut.state_b_r[69]`` in cycle 12) and 5.31 in Verilator. The run took
       53 s in the simulator and 98 s in Verilator, 55 s of it for the build
   * - ``make keccak-leak``
     - 10,031 fixed and 10,000 random runs in Verilator. Largest \|t\| 5.82
       (``state_a_r[391]`` in cycle 777). The run took 373 s of simulation beside
       other jobs. A second run, on the final RTL revision ``7d21b02``, gave the same
       largest \|t\| in 502 s
   * - ``make run-encoder_leak``
     - Bound 4.621 over 176 tests. Largest \|t\| 2.79 at lane A and 2.46 at lane B in
       the simulator, 2.92 and 2.63 in Verilator
   * - ``make run-top_derive_leak``
     - Bound 4.102 over 18 tests. Largest \|t\| 1.77 at lane A and 1.01 at lane B

``keccak_leak`` and ``encoder_leak`` are shown to fail on planted leaks. Mutant rows
M67 and M68 tie one chi random bit to zero and load share A of the key register with
both shares, and ``keccak_leak`` fails on both. M69 and M70 leave the refresh word
out of the encoder's lane shares and keep one refresh word for a whole rate block.
At RM(1,6) a lane without its refresh word holds a random RM(1,6) codeword plus the
response, whose toggle count has the same mean and variance for every response, so
the statistic of ``encoder_leak`` cannot see a missing word. The test's direct
check of every lane's refresh word flags a word that is missing (M69) or used
before (M70). M85 puts the plain parent key into the vault's
lane A and leaves lane B zero, and ``top_derive_leak`` fails on it. ``python3
dv/mutants/run.py`` caught all five in the simulator on release 1.4, and the
mutant guide gives their figures. ``top_derive_leak`` also fails when a lane register never toggles in
a run, so that a probe that reads a constant cannot pass.

``top_derive_leak`` finds a vault lane register whose toggles depend on the parent
key, as when a lane carries the plain key. It cannot find a vault that leaves the
refresh word out, because each of its runs loads the parent freshly from the Keccak
unit, whose output shares are new every time. A copy without the vault's refresh
passed it with a largest \|t\| of 1.48. The refresh matters when one stored share
pair is read again and again, and ``top_derive_refresh`` tests that case. It stores
one parent key in slot 0, then runs ten derives from that slot and eleven from the
root (the derive that made slot 0 included), and it watches the share words that the
vault's lane ports present at the four key lanes of each derive. The test fails
when two derives from one parent present the same share A word, or the same share B
word, at the same key lane, and when the two shares of a lane do not XOR to the
model's parent key. Every derived key is also fetched on its port and compared with
the model's. A working design repeats a word by chance with a probability below
10^-16 over the 800 word pairs it compares. Mutant row M86 leaves the refresh word
out of the vault's key lanes. Every pair of derives then repeats its words (180
repeats in each share for the slot parent and 220 for the root), and the test
fails, while every key stays correct. A copy with M85 applied, run once in the
simulator outside the table, fails it too, because its lane A holds the same plain
key in every derive. The test does not measure leakage. It checks that the words
change between derives, not that they are uniform or independent of the other share,
so a refresh word that changes but is not random (a counter, for example) passes it.
It does not look at the label and policy lanes.

.. list-table:: What each leakage test can and cannot find
   :header-rows: 1
   :widths: 18 41 41

   * - Test
     - Finds
     - Cannot find
   * - ``keccak_leak``, ``make keccak-leak``
     - A flip-flop bit of the Keccak unit or the keystream generator whose toggle in
       one cycle depends on the secret, such as a chi random bit tied to zero (M67)
       or a key share register loaded with both shares (M68)
     - The tag register, which it leaves out by name, leakage that shows only in a
       combination of bits or cycles, and a generator whose output is not random,
       because the test seeds it from the testbench's words
   * - ``encoder_leak``
     - A lane register of the rebuild whose toggle count depends on the response at
       second order, and, through its direct check, a lane without its refresh word
       (M69) or one refresh word kept for a whole rate block (M70)
     - A missing refresh word through its statistic alone, leakage in the
       encoder's feed path and its other registers, which it does not sample, and
       refresh words that are not random, because the testbench drives them
   * - ``top_derive_leak``
     - A vault lane register whose toggles depend on the parent key, such as lane A
       carrying the plain key (M85)
     - A vault without its refresh word, because each run loads a fresh share pair
       from the Keccak unit
   * - ``top_derive_refresh``
     - A key lane that presents the same share word in two derives from one parent,
       such as a vault without its refresh word (M86)
     - A refresh word that changes but is not random, the label and policy lanes,
       and leakage of any kind, since it measures none

The toggle model leaves out the following, and a pass says nothing about them:

* Glitches. Only flip-flop outputs are sampled, once a cycle, so transitions inside
  the combinational logic are not seen. The chi logic joins both shares of a row in
  one cone before the cross terms are registered, which is where a glitch can
  combine them.
* Coupling between wires and every other physical effect of the layout.
* Combinational leakage in general, from any net that is not a flip-flop output.
* Higher-order leakage. The Keccak test is first order, one bit in one cycle at a
  time. The lane tests add the second order at the lane registers only, one register
  and one lane position at a time. Combinations of several bits, registers or cycles
  are not tested.
* The unmasked points that the specification lists under Masking. The Keccak test
  leaves the tag register out, and the lane tests sample the lane registers alone.
* The quality of the block's own randomness. The Keccak test splits its secret
  lanes with the testbench's random words and seeds the real generator from them,
  and the encoder test drives its refresh words from the testbench.

Public-key engine testbench
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_igp_pka`` runs ``igp_pka`` with the work RAM (``igp_wram`` and its behavioural
RAM) on the engine's client port, as the top level connects them, and drives the
engine's steps in the order of the attest sequencer: ``PKA_DRAW``, one ``PKA_HASH``
for each Keccak operation of the command, ``PKA_RUN``, the ranged wipe of rows 0 to
255 and the end-of-command clear. A MEASURE runs its one ``PKA_HASH`` alone.
``dv/unit/pka/gen_vectors.py`` writes the cases with their expected values from the
model (``igp_model.attest`` and ``igp_model.p256``), and checks every good result of
the model against the cryptography package first: Q must be the public key of d,
and (r, s) must verify under it with e as the prehashed SHA3-256 digest.

The testbench stands in for three units. The entropy source hands out the case's
words in order. The Keccak lane sink takes the engine's lanes, with the lane port
held off for the vault's four root lanes ahead of a derive's tail. The Keccak
output driver puts the model's c_d, e, c_k or next M on the output port one
permutation later (144 cycles), four or six lanes on consecutive cycles, each lane
split into two random shares. Because the testbench chooses these outputs, a case
sets d, k and e directly: c_d = d - 1 gives d, and c_k = k - 1 gives k. In the stall
cases the lane port drops ready at random, the permutation takes a random 1 to 288
cycles and the entropy source withholds its acknowledge at random.

Checks
^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Step
     - Checks
   * - Every cycle
     - No one-hot state error in the engine or the work RAM. Every work RAM request
       granted in its own cycle, and none outside a step. No lane outside a hash
       step, no entropy request outside the draw, no MEASURE lane outside a MEASURE.
       The clock request high whenever the engine is busy
   * - ``PKA_DRAW``
     - Exactly 12 (ATTEST_KEY) or 36 (ATTEST_SIGN) words taken, busy until the done,
       no request after it
   * - ``PKA_HASH``
     - Every lane equal to the model's message lane (key label, M || D, or nonce
       label || e bytes || nonce entropy, and M || V for MEASURE), the last flag on
       the last lane only, every output lane taken before the done, and in a
       MEASURE the four joined lanes equal to the model's next M, in order
   * - ``PKA_RUN``, at the done
     - Status and all nine codes equal to the model's, and the output register equal
       to the model's value, all held until the clear. Every data register of the
       engine zero (the list below)
   * - Every change of ``o_out``
     - No 64-bit word of the output register equal to a word of d, k, k', c_d, c_k
       or c_d + rho (n - 1)
   * - After the wipe and clear
     - Work RAM rows 0 to 255 and the RAM's read data register zero, output
       register and data registers zero, no code at its good value, and the clock
       request low two cycles after the clear
   * - Every command
     - The run step takes the same number of cycles in every command of its kind,
       each hash step takes the same number in every command without stalls, and
       the hash and run steps together take at most 2,500,000 cycles
   * - Trace
     - From the first hash step to the run's done, each cycle's program counter,
       sequencer phase and phase cycle, work RAM request, write enable and row, lane
       valid, entropy request, MEASURE lane valid, busy and done equal those of the
       reference command of its kind. The draw is left out, because its length
       follows the entropy source

``dv/unit/pka/list_pka_flops.py`` elaborates the engine and lists every flip-flop
by register. The testbench checks each register for zero, except the sequencer, the
step state, the check codes, the status, the output register, the latched command
and hash operation, the draw and lane counters and handshake flags, and the ALU's
instruction decode. Of the engine's 2,915 flip-flop bits at the time of writing,
2,205 in 27 registers are checked.

Faults
^^^^^^

A fault fires when the program counter enters a given instruction for the given
time, after a given delay counted from the entry or from the first cycle of a given
sequencer phase, and a held one is lifted when the program next enters another
instruction. The positions come from the engine's program map in the design
guide, except that the output load faults take the instruction at which the first
run of the command loaded the output register. The model takes each fault as its effect on the engine's values (a changed
copy of d, a flipped swap bit, a changed coordinate) and gives the codes, the status
and, where it follows the fault exactly, the output. Every check that a fault hits
must hold ``CODE_BAD`` and every other one ``CODE_GOOD``. The status must be
``UNIT_CHECK`` or the status that the engine's values give. In ATTEST_SIGN the
output register takes s_1 and its check compares it with s_2, so a fault that
changes either s also fails the output check.

.. list-table::
   :header-rows: 1
   :widths: 44 28 28

   * - Fault
     - Bad codes, ATTEST_KEY
     - Bad codes, ATTEST_SIGN
   * - Low row of d_1 or d_2 flipped, once both copies are formed
     - d, executed scalar
     - d, s, output
   * - Low row of k_1 or k_2 flipped, once that copy is formed
     -
     - k, executed scalar, s, output
   * - Swap mask inverted in ladder step 160, after it is taken and before the
       step's selects
     - executed scalar
     - executed scalar
   * - Bit 300 of the scalar register flipped in step 160
     - executed scalar
     - executed scalar
   * - Low row of R0's X flipped at the start of step 160
     - curve, ladder, output
     - curve, ladder
   * - Both ALU operands of the select of T's X flipped in step 160
     - curve, ladder, output
     - curve, ladder
   * - R0's Z set to zero after the ladder
     - curve, Z, ladder, output
     - curve, Z, ladder
   * - R0's X and Z set to zero after the ladder (the point at infinity, which is on
       the curve)
     - Z, ladder, output
     - Z, ladder
   * - Low row of x_G flipped during the base point check only
     - base point
     - base point
   * - Constant x_G forced as the program writes it
     - base point, curve, ladder, output
     - base point, curve, ladder
   * - Low row of s_1 flipped once it is stored
     -
     - s, output
   * - Output load: its first row read from d_1's low row (which the program has
       cleared, so the word reads zero), every row read flipped, or its load source
       forced
     - output
     - output
   * - r set to zero once it is stored
     -
     - none, status ``UNIT_RETRY``
   * - Zeroize or unit clear 100 cycles into step 160
     - output register, codes and data registers cleared in the next cycle, no done,
       no activity for 64 cycles, and the next command passes
     - the same

The model follows the mid-ladder row and register faults on the plain coordinates,
while the engine holds them in Montgomery form, so their output is not compared, nor
that of the cleared coordinates of R0.
Their codes do not depend on the form, except with negligible probability.

Cases
^^^^^

``pka`` runs in ``make test`` and ``make pka-full`` runs the rest, in both simulators.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Run
     - Cases
   * - ``pka``
     - MEASURE from M = 0 and from a random M. ATTEST_KEY and ATTEST_SIGN with random
       values, the references of the trace. ATTEST_KEY with a zeroize and
       ATTEST_SIGN with a unit clear 8 cycles into the execute phase of the first
       MUL (instruction 29), each checked as an abort and failed unless the
       multiplier's stages ahead of its output register hold data at the abort.
       ATTEST_KEY with d_1's row flipped and its entropy acknowledges withheld,
       ATTEST_SIGN with k_2's row flipped, and ATTEST_SIGN with s = 0 from
       e = -r d mod n (``UNIT_RETRY``), each with the trace compared
   * - ``make pka-full``
     - MEASURE with M and V all ones, with V zero, and with stalls. ATTEST_KEY with
       d = 1 (reduction input 0), 1 from c_d = n - 1, 2, 3, n - 2, n - 1 from the
       greatest c_d and rho = 2^64 - 1 (reduction input near 2^448), 2^64, 2^128,
       2^255, and c_d = 2^384 - 1. m = 0, m = 2^64 - 1 with d = n - 1, lambda = 1
       from L = 0 and from L = p - 1, lambda = p - 1, and L = 2^256 - 1.
       ATTEST_SIGN with k = 1 and e = 0, k = n - 1 from the greatest c_k and
       e = n - 1, c_k = 2^384 - 1 and e = n, e = 2^256 - 1 with d = 1, a random
       e of at least n, beta_1 = 1 with beta_2 = n - 1, both B = 2^256 - 1 with
       m = 2^64 - 1 and lambda = p - 1, and s = 0 with e below n and with e of at
       least n. One random command of each kind with stalls. Every fault of the
       table above in both commands where it applies, each followed by a command
       that must pass where it aborts. Every command without stalls or an abort
       is compared with the trace of the first one of its kind

Runs
^^^^

A full command is about two million cycles: the run step takes 2,002,439 cycles in
ATTEST_KEY and 2,162,362 in ATTEST_SIGN, and the hash steps add 338 and 898 with
the testbench's Keccak timing. One ATTEST_SIGN took 3 s in the simulator, compile
included, and 23 s in Verilator after a 10 s build, on the 8-core build machine
with a load average of about 7. The machine was busier for the runs below, with a
load average of 10 to 20, which explains the spread. The cycle counts differ by a
few hundred between the two, because the withheld acknowledges are drawn from each
simulator's own random numbers.

.. list-table::
   :header-rows: 1
   :widths: 20 20 30 30

   * - Run
     - Cycles
     - Simulator
     - Verilator
   * - ``pka``
     - 10.5 million
     - 15 to 49 s, compile included
     - 180 to 239 s, of which 151 to 195 s for the run
   * - ``make pka-full``
     - 128.8 million
     - 176 to 260 s, compile included
     - 29 min 14 s, build included

On the release 2.1.1 RTL, with the engine adders' prefix tree, ``make pka-full``
passed all 66 cases with no error in both simulators (128,770,027 checks in the
simulator and 128,770,492 in Verilator).

Limits
^^^^^^

* The Keccak unit, the vault's root stream, the entropy source and the attest
  sequencer are models of the testbench, with their timing. The top-level attest
  tests run the real units.
* The engine has one lane port, and share B of its lanes is tied to zero at the top
  level, so this testbench cannot see it.
* The modular operations are reached through the command's inputs only, never as
  single instructions: reduction inputs 0 and just below 2^448 (c_d + rho (n - 1)),
  c_k of 0 and 2^384 - 1, lambda of 1 and p - 1 from L of 0, p - 2, p - 1 and
  2^256 - 1, beta of 1 and n - 1, e of 0, n - 1, n and 2^256 - 1, m of 0 and
  2^64 - 1, d and k of 1 and n - 1, s = 0 and, by deposit, r = 0. An edge inside
  the ladder or an inversion that no input reaches is not aimed at.
* The specification's cycle constant of each command includes the Keccak unit, the
  attest sequencer and the wipe, and is checked at the top level. This testbench
  checks that each step's length is constant and that the hash and run steps stay
  within 2,500,000 cycles.
* A fault is placed by program counter. If the program moves, a fault can land on
  another value, which shows as codes other than the model's, not as a pass.
* Verilator stops at the first failed check, so its run of ``make pka-full`` shows
  only the first failure. The simulator runs every case and lists each failure.

Decoder pair fault campaign
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The decoder pair must turn every single upset of its flip-flops that changes what
copy A hands to the block into a lockstep error. The ``pair`` test and ``make
pair-campaign`` check this by flipping one flip-flop bit per run, with a deposit
from the testbench on the named register.

Release 2.0 gives each copy the level-2 registers of its RM decoder and GMD
sequencer and gives the pair its pass pulse, so its flip-flop list differs from
that of release 1.x. The figures of this section, the tables included, were
measured on the single-level pair of release 1.x: the flip-flop list and the
campaign results on release 1.3, whose pair differs from release 1.4's only in its
assertions. The release 2.0 campaign follows the run commands below.

Flip-flop list
^^^^^^^^^^^^^^

``dv/unit/pair/list_flops.py`` elaborates ``igp_dec_pair`` twice. slang's syntax
tree gives every variable written in an ``always_ff`` with its type, and Yosys
(``read_slang``, ``proc``, ``opt_clean``) gives every flip-flop bit with the
register it drives. The script fails when a flip-flop bit belongs to no listed
register, when a listed register has no flip-flops or only some of its bits, when a
declared width differs from the elaborated one, or when the two totals differ. The
flops that Yosys builds for ``$past`` in assertions are not counted. Given a
synthesis log (``PAIR_SYNTH_REPORT`` in make), it also compares the register bits
that synthesis records for each copy with the bits listed under ``u_rm_a`` and
``u_gmd_a`` and under copy B. The script writes the testbench's include with one
case per register for the flip, the read and the write of an element, and the
testbench checks ``$bits`` of every register against the list.

.. list-table:: Flip-flops of the decoder pair at full size
   :header-rows: 1
   :widths: 50 20 30

   * - Part
     - Registers
     - Bits
   * - Copy A (``u_rm_a``, ``u_gmd_a``)
     - 69
     - 5,812
   * - Copy B (``u_rm_b``, ``u_gmd_b``)
     - 69
     - 5,812
   * - Delay, compare and busy history registers
     - 11
     - 874
   * - Feed checks (``u_check_a``, ``u_check_b``)
     - 4
     - 14
   * - Lockstep flag (``u_flag.state_r``)
     - 1
     - 2
   * - Total
     - 154
     - 12,514

The busy history registers ``rm_busy_d_r`` and ``gmd_busy_d_r`` (4 bits) were added
late in this release. Before they came, a synthesis log of the pair recorded 5,812
register bits for each copy (5,657 kept, 138 merged and 17 removed) and kept 886
flip-flops outside the copies, which were the listed delay, compare, feed check and
flag bits of that revision. The list has not been compared with a synthesis log of
the final pair.

Runs
^^^^

Each word is first decoded without a fault and checked against the model. That run
records copy A's outputs in every cycle and a snapshot of every listed flip-flop and
of the testbench's driver every 16 cycles. A faulted run resets the pair, writes the
last snapshot before its flip into every register and continues from there, so it
does not replay the decode from the start. Every word also gets one run restored
from a random snapshot without a flip, which must follow the fault-free run to its
end with no difference. That run fails when a register is missing from the list.

The flip is placed in a cycle from the first feed transfer to the last candidate
read, and the flipped value is seen from that cycle on. The outputs compared with
the fault-free run are the values that the block takes from copy A: its feed ready,
RM busy, GMD busy, the pass pulse, the level-1 done and the GMD done in every
cycle, the RM symbol and margin while its symbol valid is high, the failure and
trial pass flags with done, and the candidate symbol and bit in the cycles of a
candidate read.

.. list-table:: Classes of a faulted run
   :header-rows: 1
   :widths: 20 80

   * - Class
     - Rule
   * - Detected
     - The lockstep error is set, and no compared output differed more than four
       cycles before it
   * - Masked
     - No compared output differs, and the lockstep error stays low to the end of
       the run
   * - Silent
     - A compared output differs, and the lockstep error is not set within four
       cycles of the first difference

A detected run ends with a clear, after which the lockstep error must still be set.
A masked run ends early once every listed register and the driver match the
fault-free snapshot of the same cycle, because the rest of the run is then the
fault-free run. Silent runs are written to ``silent.txt`` in the test's build
folder, and the runs, detections and silent runs of each register to
``registers.txt``. Runs that flip the same bit in both copies in the same cycle are
counted apart, and their detected share is a figure, not a target.

``pair`` flips every register at least once and then bits drawn at random over the
whole list, each in a cycle drawn from the whole window, or for one run in five from
the cycles after the GMD sequencer's done. ``make pair-campaign`` flips every bit at
least once and then random bits up to 20,000 runs, each in a cycle in which its
register's value is still used. Both fail on a silent run, on a register (or, in
``pair-campaign``, a bit) with no run, when no flip lands after the GMD done, or when
a fault-free run differs from the model. Both also fail when a decoder clock request
is low while a copy of its side is busy, a check that came after the runs of the
table below.

Still-used cycles
^^^^^^^^^^^^^^^^^

The still-used cycles of a register element (one entry of an unpacked array, or the
whole register) are taken from the fault-free run of the same word, between the
first feed transfer and the last candidate read.

* An element that changes in that window holds data of this decode from its first
  change on, and only the closing clear removes it. Its still-used cycles run from
  that first change to the last candidate read, so they hold every cycle in which
  the value can still be read.
* An element that keeps one value through the window (a flag, an error bit, a
  counter bit or a word that stays zero) is read by the logic of its own instance
  while that logic works. Its still-used cycles run from the first to the last
  change of any register of the same instance (``u_gmd_a.u_dec``, for example) in
  the window. The pair's own registers belong to the pair, which works over the
  whole window.

Changes made by the closing clear do not count. Note that the span of a changing
element also holds cycles after the value's last read, so some flips in it are
masked for that reason.

You run the campaign with::

    make BUILD=build/mine run-pair       # 2,000 runs, 300 double flips
    make BUILD=build/mine pair-campaign  # 20,000 runs, 400 double flips
    make BUILD=build/mine run-pair PAIR_SYNTH_REPORT=<synthesis log>

On the release 1.x pair, ``pair`` took about 50 s of processor time in Verilator
and about 10 to 15 s in the simulator, without the builds, on a shared machine.
``pair-campaign`` tracks every element in every fault-free cycle and took about 15
minutes in Verilator.

On the release 2.0 pair (revision ``9dbb262``), ``make pair-campaign`` covered all
182 registers and all 7,362 bits of the two-level pair in 20,000 runs: 5,079
detected, 14,921 masked (10,100 of them back on the fault-free state before their
end) and none silent, 1,698 of the flips after the GMD done. The largest detection
latency was 1,414 cycles from the flip and 3 cycles from the first output
difference. The clock requests were low in all 93,971 idle RM cycles of 891 gaps and
all 5,795 idle GMD cycles of 380 gaps. All 1,140 deposits of copy A's GMD done in
the read pauses were detected within 3 cycles of the first difference. Of the 400
runs that flip the same bit in both copies in the same cycle, 107 (26%) were
detected and 46 changed a copy A output without a lockstep error. The run passed
its 27,827 checks in 1 min 26 s in Verilator, 67 s of it simulation, on a shared
machine. The release 2.0 pair is smaller than the release 1.x pair of the tables
above (7,362 against 12,514 bits), and the campaign runs at its own, shorter words.

Clock requests in idle
^^^^^^^^^^^^^^^^^^^^^^

Each decoder clock request must fall once its side has no more work, so that an
upset or a design change that holds a gate open is seen. In every fault-free
decode the testbench notes the last cycle in which each term of the request (see
Clock requests in the design guide) was seen and how long it holds the request:

.. list-table::
   :header-rows: 1
   :widths: 45 20 35

   * - Term
     - Request
     - Holds the request for
   * - Copy A busy (RM), copy A busy or done (GMD)
     - both
     - The cycle and the two cycles after, through the busy history
   * - Copy B busy, symbol valid of either RM copy
     - own side
     - The cycle only
   * - Feed valid (RM), GMD start or candidate read (GMD)
     - own side
     - The cycle of the transfer and the cycle after, through the delay registers

A cycle after the last hold of every term of a side is an idle cycle of that side,
and its request must be low in it. Idle cycles run until the next feed, start or
candidate read. The check runs in every cycle of the fault-free decodes, not in the
faulted runs. The GMD side is idle before the start, in the pauses of the
candidate reads (while the rebuild waits for a permutation) and after the last
read. The test fails when a request is high in an idle cycle, or when no idle
cycle of either side was checked.

Decoder clock gates in idle
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The unit test ``pair`` checks the decoder pair's two clock requests, and the
top-level tests given ``+idle_clocks`` check the gates that those requests drive.
The testbench reads the enables of units ``CG_RM`` and ``CG_GMD`` in ``igp_top``
at every falling edge, which is the value that the gate latch passes to the next
rising edge. A command counts as a decode when the GMD sequencer was started
between its start and its result push. From the fourth cycle after that push, both
enables must be low in every cycle until the next command is written to ``CMD`` or
``ZEROIZE`` or taken from the queue, or until a zeroize, a reset or a fault request
of the testbench comes. Every enable is forced on in a zeroize and in reset, so
those end the check.

The bound of four cycles is made up of the clear that the post step sends in the
cycle after the push, the ``PAIR_DELAY`` (2) cycles for which the pair holds a
clock request after its last use, and one cycle for the gate latch. In the passing
runs of ``top_pair_idle`` and ``top_window`` each enable was high in one cycle only
after the push, the cycle of the clear, and low from the second cycle on, so the
bound has two cycles of margin.

Each decode must also have raised both enables in at least one cycle without a
clear, so a probe that reads a constant fails. The test fails when an enable is high
in a checked cycle, when no decode was seen, or when no cycle was checked.

.. list-table:: Idle gate checks, seed 1, both simulators, release 1.x
   :header-rows: 1
   :widths: 34 22 22 22

   * - Target
     - Decodes
     - Idle stretches
     - Cycles checked
   * - ``make run-top_pair_idle``
     - 25
     - 25
     - 651
   * - ``make run-top_reconstruct``
     - 1
     - 1
     - 31
   * - ``make run-top_window``
     - 9
     - 9
     - 565

Most stretches are short, because the tests write the next command soon after
reading the result. In the release 1.x runs of ``top_pair_idle`` 21 stretches held
31 cycles each and four held none, because an ``ERR_FAULT`` result starts its fatal
zeroize in the cycle after the push, and in ``top_window`` eight stretches held 4 to
10 cycles and one held 517.

The check was shown to fail on copies of the release 1.x RTL that are not
committed:

.. list-table:: Idle gate check on altered RTL
   :header-rows: 1
   :widths: 40 30 30

   * - Change in ``igp_top``
     - Simulator
     - Verilator
   * - GMD wake term ORed with ``1'b1``
     - Fails in ``top_pair_idle`` (14 stretches), ``top_reconstruct`` (1) and
       ``top_window`` (9)
     - Fails in ``top_pair_idle`` and ``top_reconstruct`` at the first stretch
   * - RM wake term ORed with ``1'b1``
     - Fails in ``top_pair_idle`` (15 stretches), ``top_reconstruct`` (1) and
       ``top_window`` (9)
     - Fails in ``top_pair_idle`` and ``top_reconstruct`` at the first stretch

Without the check, ``top_reconstruct`` and ``top_window`` pass on both altered
copies. ``top_pair_idle`` fails on them without the check too, but only later and
indirectly, because the always-open gate lets a flip of the first compare stage
reach the compare at once, so the fatal alert comes before the result of
``nd2.run`` (GMD) or ``nd3.run`` (RM).

Done in a read pause
^^^^^^^^^^^^^^^^^^^^

A flip of copy A's GMD state register to done while the GMD clock is stopped between
two candidate reads once escaped the four-cycle limit (see the end of Results). The
test deposits this fault directly for every word. The pauses are the runs of cycles
between the first and the last candidate read in which the fault-free GMD clock does
not run. The fault is placed in the first, the middle and the last stopped cycle of
every pause, in two forms: a flip of the done bit alone (the upset that escaped),
and a deposit of the whole done state. The done state is taken from the fault-free
run of the word. Each run starts from the last snapshot and is judged as a faulted
run of the campaign. Copy A's GMD flags are compared at the rising edge as well as
at the falling edge in every faulted run, because a flip on the falling edge can
open the clock and be gone again before the next falling edge sample. A run passes
when it is detected within four cycles of the first output difference, or when no
output differs.

.. list-table:: Idle and read pause checks of ``make run-pair``, seed 1, release 1.x
   :header-rows: 1
   :widths: 40 30 30

   * - Check
     - Verilator
     - Simulator
   * - Idle cycles with the RM request low
     - 11,711 in 40 gaps
     - 11,711 in 40 gaps
   * - Idle cycles with the GMD request low
     - 2,660 in 140 gaps
     - 2,660 in 140 gaps
   * - Done deposited in a read pause
     - 600 runs, 600 detected
     - 600 runs, 600 detected
   * - Largest latency of a pause run from the first difference
     - 3 cycles
     - 3 cycles

``make pair-campaign`` (seed 2) runs the same checks on its own words. On the 64
words of release 1.x it checked 37,509 RM idle cycles in 128 gaps and 8,512 GMD
idle cycles in 448 gaps, and all 1,920 of its pause runs were detected, 3 cycles
after the first difference at most. Its campaign figures are those of the table in
Results.

Both checks were shown to fail on copies of the release 1.x RTL that are not
committed. With the
GMD clock request ORed with a constant 1 (the line of mutant M66), the test failed on
2,660 idle cycles with the request high. With the RM request ORed with a constant 1,
it failed on 11,711 idle cycles. With copy A's done taken out of the GMD busy
history, 200 of the 600 pause runs escaped (the flip of the done bit in the first
and the middle cycle of each pause) with no lockstep error within four cycles, while
the 2,000 random runs of the same test had no silent run. Without the rising edge
compare, all 600 pause runs on that copy counted as detected, because the done
lasted half a cycle and no difference was seen to time the late lockstep error from.

Results
^^^^^^^

.. list-table:: Decoder pair fault campaign on the release 1.3 RTL
   :header-rows: 1
   :widths: 16 16 16 16 12 24

   * - Run
     - Detected of all runs
     - Masked (ended early)
     - Registers, bits flipped
     - Flips after done
     - Largest latency from the flip, from the first difference
   * - ``make run-pair``, Verilator, seed 1
     - 350 of 2,000
     - 1,650 (1,221)
     - 154 of 154, 1,840 of 12,514
     - 497
     - 2,831 and 3 cycles
   * - ``make run-pair``, simulator, seed 1
     - 357 of 2,000
     - 1,643 (1,199)
     - 154 of 154, 1,861 of 12,514
     - 535
     - 2,703 and 3 cycles
   * - ``make pair-campaign``, seed 2
     - 4,781 of 20,000
     - 15,219 (11,441)
     - 154 of 154, 12,514 of 12,514
     - 2,842
     - 2,688 and 3 cycles

No run was silent. Of the 300 double flips of ``make run-pair``, 65 were detected in
Verilator (21%) and 59 in the simulator (19%), and in 39 and 29 of the 300 copy A's
outputs changed with no lockstep error. Of the 400 of ``make pair-campaign``, 86
were detected (21%), and in 59 the outputs changed with no error. A flip of the same
bit in both copies in the same cycle meets copy B two cycles earlier in its work,
and when the register holds its value for longer than that, both copies compute the
same wrong output, which the compare cannot see. The two simulators draw different
random numbers from the same seed, so their runs differ. The ``make run-pair``
and ``make pair-campaign`` figures include the check of the clock requests against
the busy flags, the idle request check and the read pause deposits. The campaign was
run again with them and gave the same detected, masked and silent counts.

One fault is known to have escaped the four-cycle limit. ``make pair-campaign``
found it once, before the busy history registers and before copy A's done joined the
GMD clock request. Copy A's GMD state register was flipped while the GMD clock was
stopped in a pause between two candidate reads. Copy A raised ``o_gmd_done`` at
once, because its outputs follow its state register directly, and the lockstep
error rose only after the next candidate read opened the clock, 7 cycles after the
first difference. The copy's one-hot check flags the state in the cycle after the
flip. With copy A's done in the GMD clock request alone, a directed run of the same
flip gave the lockstep error after 6 cycles, because the request dropped with the
done and the difference waited for the next read to pass the two GMD stages of the
compare. The final pair also takes copy A's done into its GMD busy history, which
holds the clock for two more cycles. ``make run-pair`` now deposits this fault in
every read pause of every word (see Done in a read pause), and every such run on the
final RTL is detected 3 cycles after the first output difference.

Before the still-used cycles of registers that keep one value were narrowed to their
instance's working cycles, and before the busy history registers, ``make
pair-campaign`` gave 4,658 detected and 15,342 masked runs of 20,000 with none
silent, over 152 registers and 12,510 bits.

Cover points
------------

The cover points are SystemVerilog covergroups and ``cover property`` statements in
``dv/coverage``. ``igp_cover_bind.sv`` binds each one into the module that holds the
signals it samples, so the RTL carries none of them, and every test that
instantiates that module counts towards it. Verilator records them with
``--coverage-user`` in the same data files as lines and branches. Covergroups use
plain bins and plain crosses only, because Verilator 5.052 ignores ``binsof`` and
returns zero from ``get_coverage()``. ``make coverage`` fails when any bin or cover
property is never hit over the merged runs.

.. list-table::
   :header-rows: 1
   :widths: 26 18 56

   * - Point
     - Bound into
     - Hit when
   * - ``gmd_level1_cg``
     - ``igp_gmd``
     - The first passing level-1 trial, read from ``o_trial_pass`` at the
       level-done pulse, is trial 0, 1, 2, 3 or 4 (one bin each). Sampled in the
       shipped configuration only, five trials a level over t = 4
   * - ``gmd_level2_cg``
     - ``igp_gmd``
     - The first passing level-2 trial, read at ``o_done`` of a decode without
       ``o_fail``, is trial 0, 1, 2, 3 or 4 (one bin each), and a decode ends with
       ``o_fail`` (bin ``err_decode``). Shipped configuration only
   * - ``gmd_limit_cg``
     - ``igp_gmd``
     - At each level, trial 0, 1, 2, 3 or 4 passes with 2L - delta = 8, where L is
       the degree the Berlekamp-Massey recursion ends with (a cross of 2 levels by
       5 trials). On a correct decode L = tau + delta, so this is
       2 tau + delta = 8 at the limit of that trial
   * - ``decode_cg``
     - ``igp_top``
     - A reconstruct whose decode passed both levels posts ``ERR_TAG``, so one of
       its levels decoded a wrong word, and one whose decode failed posts
       ``ERR_DECODE``
   * - ``status_cg``
     - ``igp_regs``
     - A result is posted with each of these statuses: ``OK``, ``ERR_POWER``,
       ``ERR_HEALTH``, ``ERR_BUS``, ``ERR_HEADER``, ``ERR_TAG``, ``ERR_NO_ROOT``,
       ``ERR_SLOT_LOCKED``, ``ERR_PARENT``, ``ERR_LOCKED`` and ``ERR_FAULT``
       (posted only on a fault, by ``regs``, ``top_status_fault`` and the other
       fault tests). ``ERR_DECODE`` is counted by ``decode_cg`` and
       ``gmd_level2_cg``, not here
   * - ``locked_cg``
     - ``igp_regs``
     - An enroll, a reconstruct and a derive each end with ``ERR_LOCKED``
   * - ``c_cmd_full_refuses_push``
     - ``igp_regs``
     - A ``CMD`` write completes with ``o_pslverr`` while the command queue is full
   * - ``c_res_full_holds_dispatch``
     - ``igp_regs``
     - A command waits in the queue with the dispatcher idle because the result
       queue is full
   * - ``c_recov_power``, ``c_recov_health``, ``c_recov_bus``,
       ``c_recov_sideload``
     - ``igp_alert_pwr``
     - Each recoverable cause is raised
   * - ``c_fatal_fsm``, ``c_fatal_mismatch``
     - ``igp_alert_pwr``
     - A state check fails, and two state copies differ
   * - ``ahb_event_cg``
     - ``igp_ahb_mgr``
     - In a read and in a write burst: an ERROR response, a restarted burst that
       completes, and an ERROR at the retry limit
   * - ``c_clear_in_read_burst``, ``c_clear_in_write_burst``
     - ``igp_ahb_mgr``
     - A zeroize clears the manager with a read or a write burst in flight
   * - ``c_ack_never_rises``, ``c_ack_never_falls``
     - ``igp_puf_seq``
     - The power acknowledge times out while the sequencer waits for it to rise,
       and while it waits for it to fall
   * - ``c_health_bias``, ``c_health_stuck``, ``c_health_both``
     - ``igp_puf_seq``
     - A readout fails the bias test alone, the stuck-word test alone, and both
   * - ``c_write_phase``
     - ``igp_puf_seq``
     - A complement write is made
   * - ``c_dwell_zero``, ``c_dwell_nonzero``
     - ``igp_puf_seq``
     - The dwell counter is loaded after the last write with ``AGE_CTRL.dwell``
       zero, and with it nonzero
   * - ``c_off_after_end``, ``c_off_after_rise_timeout``,
       ``c_off_after_fall_timeout``, ``c_off_after_clear``, ``c_off_after_reset``
     - ``igp_puf_seq``
     - The off count takes its first step after each kind of power-down: the end
       of a readout, a rising-acknowledge timeout, a falling-acknowledge timeout, a
       clear and reset. The cover module records the last of these events itself
   * - ``c_rise_held``
     - ``igp_puf_seq``
     - A power-up waits for the off-time alone, with the acknowledge low and the
       synchronizer flushed
   * - ``zeroize_cg``
     - ``igp_dispatch``
     - A zeroize starts in idle, in each of the nine enroll steps, the eleven
       reconstruct steps (the level-1 pass, level-1 GMD, level-2 pass and level-2
       GMD among them) and the two derive steps
   * - ``c_zeroize_mid_decode``
     - ``igp_dispatch``
     - A zeroize starts in the level-1 or level-2 GMD step while the GMD sequencer
       is busy
   * - ``c_reset_in_enroll``, ``c_reset_in_reconstruct``, ``c_reset_in_derive``,
       ``c_reset_in_lock``
     - ``igp_dispatch``
     - Reset is asserted while each kind of command runs, before its result
   * - ``sideload_cg``
     - ``igp_vault_sideload``
     - Every port acknowledges each outcome: a key, an empty slot, a
       non-exportable slot, a slot of another port, and a request during a zeroize
       (a cross of 4 ports by 5 outcomes)
   * - ``c_four_requests``
     - ``igp_vault_sideload``
     - All four engines request in the same cycle
   * - ``fault_cg``
     - ``igp_alert_pwr``
     - A posted ``ERR_FAULT`` sets ``ALERT_CAUSE.fault`` at the next edge (one bin)
   * - ``class_cg``
     - ``igp_puf_ro``
     - A finished sum gets class 0, 1, 2 or 3 (one bin each). Only an enroll forms
       sums
   * - ``c_ro_tie_one``, ``c_ro_tie_zero``
     - ``igp_puf_ro``
     - A tied bit (S = 0) takes 1 from its group's tie word, and one takes 0
   * - ``c_ro_count_below``, ``c_ro_count_above``, ``c_ro_count_saturated``
     - ``igp_puf_ro``
     - A count lies below the window, above it without saturating, and at 65,535
   * - ``c_ro_health_window``, ``c_ro_health_class0``, ``c_ro_health_bias``,
       ``c_ro_health_stuck``
     - ``igp_puf_seq``
     - An RO readout ends without a power failure and fails the count window, the
       class 0 limit, the bias test and the stuck-word test
   * - ``c_ro_ack_never_rises``, ``c_ro_ack_never_falls``
     - ``igp_puf_seq``
     - The RO power acknowledge times out while the sequencer waits for it to rise,
       and while it waits for it to fall
   * - ``c_ro_zeroize_in_gate``, ``c_ro_zeroize_in_stop``,
       ``c_ro_zeroize_in_reads``, ``c_ro_zeroize_in_enroll_gap``
     - ``igp_top``
     - The clear of a zeroize finds the RO front end in a gate, in the stop wait,
       in the count reads (reading, or with a read on the port) and, in an enroll,
       between the read of pair 31 and the next gate
   * - ``c_ro_reset_in_gate``, ``c_ro_reset_in_stop``, ``c_ro_reset_in_reads``,
       ``c_ro_reset_in_enroll_gap``
     - ``igp_top``
     - The first reset edge finds the RO front end in each of the same four phases
   * - ``c_header_sram_on_ro``, ``c_header_ro_on_sram``
     - ``igp_helper``
     - A fetched record with the SRAM header is checked with the RO source selected,
       and one with the RO header with the SRAM source selected
   * - ``c_ro_enroll_dispatch``
     - ``igp_dispatch``
     - An RO enroll leaves its one readout for the majority pass and the KDF
   * - ``lockstep_cg`` (``outside``, ``in_window``)
     - ``igp_dispatch_seq``
     - The lockstep error rises outside a timed window, and inside one
   * - ``forced_close_cg``
     - ``igp_dispatch_seq``
     - The window reaches its end count outside the tag check stage and posts by
       itself
   * - ``code_cg`` (``tag``, ``schedule``, ``fault``, each ``bad`` and
       ``invalid``)
     - ``igp_dispatch_seq``
     - At the post at the end count, the tag code, the schedule code and the window
       fault code, as the post decides on them, hold ``CODE_BAD``, and hold a value
       that is neither ``CODE_GOOD`` nor ``CODE_BAD``
   * - ``pair_cg.index_error``
     - ``igp_dec_pair``
     - The feed index check of either copy flags a transfer
   * - ``pair_cg.clock_held_by_reads``
     - ``igp_dec_pair``
     - The GMD clock request is held by the candidate reads of the last two cycles
       alone, with both GMD copies and the delayed busy flags idle, no symbol valid
       and no delayed start
   * - ``lockstep_cause_cg``, ``keystream_cause_cg``
     - ``igp_alert_pwr``
     - ``ALERT_CAUSE.lockstep`` rises, and ``ALERT_CAUSE.keystream`` rises
   * - ``keystream_cg``
     - ``igp_top``
     - The keystream check first sees a step whose used bits are all zero, and a
       busy Keccak cycle without a seed, each in an enroll, inside a reconstruct
       window and in a derive (two points of three bins)
   * - ``c_seed_done``, ``c_step_seeded``
     - ``igp_keystream``
     - A seed draw ends after its warm-up, and the seeded generator steps
   * - ``c_clear_in_draw``, ``c_clear_in_warm``
     - ``igp_keystream``
     - A clear finds the generator drawing its seed words, and warming up
   * - ``c_ack_withheld``
     - ``igp_keystream``
     - The generator's entropy request waits 64 cycles for its acknowledge
   * - ``c_enroll_seed``, ``c_reconstruct_seed``, ``c_derive_seed``
     - ``igp_dispatch_seq``
     - The seed draw step of an enroll, a reconstruct and a derive runs
   * - ``c_zeroize_in_seed``
     - ``igp_dispatch_seq``
     - A zeroize comes during a seed draw step
   * - ``fallback_clear_cg``
     - ``igp_dispatch_seq``
     - The response clear starts at the rebuild's scheduled end count, without the
       rebuild's done
   * - ``attest_command_cg``
     - ``igp_dispatch``
     - MEASURE, ATTEST_KEY and ATTEST_SIGN each start (the command pop), MEASURE
       posts ``OK`` and ``ERR_LOCKED``, and ATTEST_KEY and ATTEST_SIGN each post
       ``OK``, ``ERR_NO_ROOT`` and ``ERR_FAULT``. ``ERR_RETRY`` needs r = 0 or s = 0,
       which no top-level test can reach, so ``pka_run_cg`` counts it in the engine
   * - ``pka_run_cg``
     - ``igp_pka`` and ``igp_top``
     - At the done of the engine's run step, its status is ``UNIT_OK`` and
       ``UNIT_RETRY`` (the engine's unit test alone, with chosen d, k and e), and
       each of the nine check codes holds ``CODE_BAD`` (one bin each). The
       deposit plans of ``top_attest_fault`` and ``top_attest_fault_alu`` fail all
       nine between them, and the engine's unit test fails some of them too
   * - ``pka_abort_cg``
     - ``igp_pka`` and ``igp_top``
     - A zeroize and a reset come while the engine's run step runs, and the
       engine's draw waits 64 cycles for an entropy acknowledge

Every cover point takes its signals into flops of its own cover module and covers
those flops. Verilator 5.052 samples some signals of a ``cover property`` after the
clock edge has updated them and some before, and on a small model a plain ``cover
property`` of a combinational signal and a flop counted a cycle that never
occurred. The flops hold no defined value before the first edge, so no point counts
anything at that edge. A point that follows a reset (``c_reset_in_*``) records the
command kind in the cycle before the first reset edge. ``fault_cg``,
``lockstep_cause_cg``, ``keystream_cause_cg``, ``keystream_cg``, ``pair_cg``,
``fallback_clear_cg`` and the points of the window are covergroups,
because the tests that reach them call ``$assertoff``, and Verilator 5.052 applies
``$assertoff`` to every assertion and ``cover property`` of the model, whatever
scope it names. In release 1.2 only the RO points and ``fault_cg`` had this form.
The GMD points are bound by module, so both GMD copies of the decoder pair count
towards them.

Coverage
--------

``make coverage`` measures line and branch coverage of the shipped RTL (the files of
``rtl/igp.f``) in Verilator, together with the cover points above. You run it
with::

    make coverage JOBS=6

It builds each distinct testbench once with ``--coverage-line`` and
``--coverage-user`` under ``$(BUILD)/cov``, one shared build for every top-level
test and one build for each unit test, runs every test of ``make test`` in Verilator
with the same seeds and inputs, and merges the data files with
``verilator_coverage``.

CI measures the same figures without running the tests twice::

    make test TEST_COVERAGE=1 JOBS=8
    make coverage TEST_COVERAGE=1

With ``TEST_COVERAGE=1``, ``make test`` builds the Verilator model of every covered
test with the same flags and cover modules, and each Verilator run leaves its data
file in the test's folder. The simulator's file lists do not get the cover modules.
``make coverage TEST_COVERAGE=1`` then only reads the data of those runs and the
results of ``make test`` in ``$(BUILD)/results``, and it fails on a missing data
file or a failed run as above. ``make test`` deletes the data files of earlier runs
before it starts, so data from another revision is never read. The idle power test is left out because it runs its own
toggle-coverage build over an idle window. ``dv/coverage/report.py`` then folds the
points of every instance of a source line into one, prints the figures of each unit
folder and of the whole block, lists every point never reached, and prints the count
of each cover point. The run fails when a test fails, when a data file is missing or
holds a line it cannot read, when an exclusion matches no point, when lines or
branches of the whole block are below 90%, or when a cover point is never hit. The
merged data is kept in ``$(BUILD)/cov/merged.dat`` and an annotated copy of every
source file in ``$(BUILD)/cov/annotate``.

Verilator 5.052 sorts its points into line points (statement blocks, ``case`` arms
and the arms of some ``if`` chains) and branch points (the other ``if`` and ``else``
arms, and both arms of ``?:``). The figures keep its sorting. Testbench files and
the cover point files are not counted.

Exclusions
~~~~~~~~~~

Every exclusion is a line of ``dv/coverage/exclusions.txt`` with its reason. A line
names the file, the source text of the excluded statement (after an optional anchor
line, written ``anchor >> text``) and the kind of point, so the exclusion follows
the statement when lines move. Only code that the design cannot reach, and
simulation-only code, is excluded. The file holds 11 exclusions. The one added in
release 1.4 is a constant function of the keystream generator, and none was added
for the anti-aging logic, the status maps, the RO source, the decoder pair, the
window check, the masked Keccak unit, the lane refresh or the two-level code. The dispatcher's
``ERR_DECODE`` arm needs none either. The block takes it on every decode that no
level-2 trial passes (``top_window``, ``top_gc_agree``, ``top_agree``), and ``regs``
reaches it through a behavioural GMD unit that reports a failed decode.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Excluded
     - Reason
   * - Constant functions in ``igp_rs_enc``, ``igp_rs_dec``, ``igp_gf_inv`` and
       ``igp_keystream``
     - They compute constant tables while the model is built and are never called
       in simulation
   * - ``default`` arms of the encoder and helper operation decoders
     - The dispatcher drives ``i_op`` only with the named values of
       ``encoder_op_e`` and ``helper_op_e``
   * - ``default`` arm of the Keccak client mux in ``igp_top``
     - The four ``keccak_client_e`` values fill its two bits
   * - Every ```ifndef SYNTHESIS`` block
     - Assertions and their support logic, which synthesis never reads

Figures
~~~~~~~

The figures below were measured by ``make coverage`` in the CI run of the release 1.4
RTL (56 tests). Points are counted once per source statement, whatever the
number of instances and tests that reach them. Each cell gives the points reached of
the points in the folder.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Unit folder
     - Lines
     - Branches
   * - ``alert``
     - 4 of 4 (100.0%)
     - 14 of 14 (100.0%)
   * - ``common``
     - 34 of 34 (100.0%)
     - 64 of 64 (100.0%)
   * - ``encoder``
     - 22 of 22 (100.0%)
     - 68 of 68 (100.0%)
   * - ``enroll``
     - 53 of 53 (100.0%)
     - 116 of 116 (100.0%)
   * - ``gmd``
     - 18 of 18 (100.0%)
     - 34 of 34 (100.0%)
   * - ``helper``
     - 32 of 32 (100.0%)
     - 92 of 92 (100.0%)
   * - ``keccak``
     - 42 of 42 (100.0%)
     - 64 of 64 (100.0%)
   * - ``keystream``
     - 15 of 15 (100.0%)
     - 34 of 34 (100.0%)
   * - ``pair``
     - 18 of 18 (100.0%)
     - 28 of 28 (100.0%)
   * - ``puf``
     - 79 of 79 (100.0%)
     - 197 of 198 (99.5%)
   * - ``regs``
     - 99 of 110 (90.0%)
     - 164 of 164 (100.0%)
   * - ``rmdec``
     - 46 of 46 (100.0%)
     - 82 of 82 (100.0%)
   * - ``rsdec``
     - 50 of 50 (100.0%)
     - 52 of 52 (100.0%)
   * - ``top``
     - 7 of 7 (100.0%)
     - none in the folder
   * - ``vault``
     - 36 of 36 (100.0%)
     - 50 of 50 (100.0%)
   * - Whole block
     - 555 of 566 (98.1%)
     - 1,059 of 1,060 (99.9%)

The points never reached are the ten ``case`` arms of the three status maps of ``igp_dispatch_seq`` (lines 92 to 95, 101 to 104, 110 and 111), the ``default`` arm of the dispatcher's state decoder (``igp_dispatch`` 304, see the known issues) and the upper arm of the gate clamp in ``igp_puf_ro`` (216).

Verilator 5.052 never counts a ``case`` arm that ends in ``return``. The status
maps ``puf_result``, ``helper_result`` and ``derive_result`` are built of such
arms, and their ten arms stay at zero although every status they return is posted
(``status_cg`` shows each of them, ``ERR_FAULT`` included). A small model with the
same construct gives the same result. They are counted as misses, not excluded.

``igp_puf_ro`` clamps ``RO_CTRL.gate`` to 10 to 12 before it uses it. The register
refuses every other value (``apb_prdata`` proves ``a_gate_range``), so neither arm
of the clamp acts in the block once it is reset. The lower arm is reached before the
first reset edge, while the register holds a random value, and by the RO front end's
unit tests, whose configuration is zero before the first readout. No test drives a
gate above 12. The upper arm is counted as a miss, not excluded, because a unit test
can reach it by driving a gate of 13 to 15 into the front end.

Of the 166 bins and cover properties, all 166 were hit in the same
run. The zeroize bins of the enroll, reconstruct and derive steps are hit by
``regs``, and those of the enroll read and store, the reconstruct fetch and decode
and the derive run by the top-level tests too. ``top_ro_cover`` alone hits the RO
zeroize points in the stop wait and the enroll gap, the RO reset points in the stop
wait, the count reads and the enroll gap, the RO bias and stuck-word failures and
the falling RO acknowledge timeout. ``top_ro_abort`` hits the zeroize points in a
gate and in the count reads and the reset point in a gate. Its reset after the read
of pair 31 meets the first gate cycle of the next group, because the units enter
reset one cycle after the port, so it counts as a second reset in a gate. The gap of
an enroll after its last pair read lasts one cycle, so ``top_ro_cover`` starts its
reset for the enroll gap point after the read of pair 30.

One ``make coverage JOBS=6`` of the 40 tests of release 1.2 took 12 min 0 s on the
8-core build machine while other jobs loaded it, and used 39 min of processor time.
A run with ``JOBS=8`` on an idle machine was not measured.

Formal proofs
-------------

``make formal`` runs every proof under ``formal/``. Each proof is a folder that
holds one ``.sby`` file named after the folder and its harness files. A structural
check on the whole block holds a Yosys script (``.ys``) named in the same way
instead, or one script per task named after the folder and the task
(``key_cone_apb.ys``) with the steps they share in a script of another name, and
passes when Yosys ends without error. The runner copies ``rtl/``
and ``formal/`` into ``$(BUILD)/formal/src``, runs the proofs in parallel
(``JOBS``), each in its own folder under ``$(BUILD)/formal`` and under a wall-clock
limit (``FORMAL_TIMEOUT``, 180 s), and prints the mode, engine, bound and result
of each as it ends. It passes only if every proof reports ``PASS``. An undecided
(``UNKNOWN``), timed-out or errored proof fails, and so does a folder without its
proof file. You can run some proofs alone with ``FORMAL_ONLY=name,name``.

Yosys reads the RTL through read_slang, which takes immediate assertions and a
clocked ``assert property`` of one expression only. The harnesses state each
property in that form, and most of them define ``SYNTHESIS`` so that the RTL
assertions stay out of the proof. read_slang has no ``$onehot``, so the copied RTL
spells it with ``$countones``. Each proven property is also written as a
concurrent assertion at the end of its module and runs in the simulator in the
unit and top-level tests. The two-pair timing proof ``ct_pair`` is the exception,
because no single assertion can compare two pairs. The no-fault property of the
decoder pair runs as ``a_no_error_without_fault`` in the pair testbench, which holds
while no flip is armed. The engine timing proof ``ct_pka`` is checked in the simulator
across steps instead of across copies: ``a_step_trace`` (``dv/sva/igp_pka_sva.sv``)
signs the control outputs of each engine step and fails when a step of the same
kind, command and Keccak operation that saw the same handshake inputs gave other
outputs or took another number of cycles.

A ``prove`` task with ``abc pdr`` is unbounded. A ``prove`` task with ``smtbmc`` is
a k-induction, and the depth given is k, so it is unbounded as well once it passes.
A ``cover`` task is a bounded search and states its depth. Every harness resets the
design in its first cycle and leaves reset free afterwards unless the table says
otherwise. ``make formal`` holds 37 tasks in 17 proofs on the release 2.0 tree. The
count was made as ``formal/run.py`` finds the tasks, not from a run: every task that
``sby --dumptasks`` lists for a proof file (one for a file without tasks) and every
task script of a structural check. Release 2.0 added no proof and no task, and it
changed the harnesses of the decoder proofs, the pair proofs, the AHB manager, the
helper, the work RAM mux and the key cone, whose run times are not given here. The
run times of ``keccak_chi`` and ``vault_zeroize`` come from ``make formal
FORMAL_ONLY=keccak_chi,key_cone,vault_zeroize JOBS=2`` on the release 1.4 RTL, in
which all six tasks passed. In release 1.2
one ``make formal`` with ``JOBS=4`` ran the 29 tasks of that release in 110 s while
other jobs loaded the 8-core build machine, and the run time of the off-time proof
comes from that run. The run times of the other information flow and ordering proofs
come from an earlier run of the 24 tasks then in place, which took 127 s with
``JOBS=4`` on the same machine.

Release 2.1 adds the engine proofs ``ct_pka`` (four tasks) and ``pka_zeroize`` (two
tasks) and the ``attest`` task of the key cone, for 44 tasks in 19 proofs. It
changes the harnesses of ``key_cone``, ``zeroize_wiring``, ``vault_zeroize`` and
``wram_mux``. ``apb_prdata`` and ``queue_order`` pass unchanged, because their
harnesses leave the opcode and the register address free. The run times given for
the release 2.1 proofs come from ``make formal FORMAL_ONLY=name JOBS=2`` on the
release 2.1 RTL while other jobs loaded the 8-core build machine. The mend of the
off-time and zeroize defects then changed the harnesses of ``puf_off_time``,
``vault_zeroize`` and ``zeroize_wiring``, with no new task. Their run times come from
one ``make formal`` of these three proofs with ``pka_zeroize``, ``key_cone`` and
``sideload_arb`` (``FORMAL_ONLY`` and ``JOBS=4``), in which all 13 tasks passed.
Release 2.1.1 adds ``pka_add`` (one task), for 45 tasks in 20 proofs.

Constant time
~~~~~~~~~~~~~

Each constant-time proof places two copies of a unit in one harness. The copies
share the clock, reset, clear, start, valid and level inputs. Every data input is a
separate free input for each copy: the RM block bits and classes, the level-1
symbol that a level-2 block is correlated with, the syndromes, erasure positions
and erasure count, the received symbols and their margins, and the read index of
the decoded words. The proof shows that every handshake and timing output is equal
in both copies in every cycle after the first reset, at both levels. Pass, fail,
the binary flag and the trial pass flags are data and are not compared, nor are the
symbols, bits, margins, reliabilities and candidate symbols.

The small size is RM(1,4), and RS over GF(2^4) with ``POLY`` 19, N = 12, T = 2 and
three GMD trials of erasure step 2. The full size is the block's own, RM(1,6) and
RS(47,39) over GF(2^6) with five GMD trials of erasure step 2.

.. list-table::
   :header-rows: 1
   :widths: 10 24 20 22 24

   * - Proof
     - Unit and size
     - Outputs compared
     - Engine, mode and bound
     - Leaves out
   * - ``ct_rmdec``
     - ``igp_rm_dec`` with 8 butterflies, at RM(1,4) (``small``, ``cover``) and
       RM(1,6) (``full``). The level is shared and held while a block is in
       flight, and each copy has its own level-1 symbol
     - ``o_busy``, ``o_feed_ready``, ``o_sym_valid``, ``o_fsm_err``
     - ``abc pdr``, prove, unbounded. Cover with smtbmc and Yices, depth 16,
       reaches symbols that differ between the copies at each level and a block
       that leaves as the next arrives at each level.
     - ``o_sym``, ``o_margin``, the decoder's own assertions, and at RM(1,6) the
       restated schedule
   * - ``ct_rsdec``
     - ``igp_rs_dec`` with its binary check, at the small size (``small``,
       ``cover``) and at RS(47,39) over GF(2^6) (``full``)
     - ``o_busy``, ``o_cand_valid``, ``o_done``, ``o_fsm_err``
     - ``abc pdr``, prove, unbounded. Cover with smtbmc and Yices, depth 36,
       reaches a pass flag that differs between the copies and a codeword that
       only one copy finds binary.
     - ``o_pass``, ``o_binary``, ``o_cand_sym``, and at full size the schedule
       assertions
   * - ``ct_gmd``
     - ``igp_gmd`` with its RS decoder over both levels, at the small size
       (``small``) and the full size (``full``). The cover task reads a smaller
       code, GF(2^4) with N = 6, T = 1 and two trials of erasure step 1, so that
       a whole two-level decode fits its depth
     - ``o_busy``, ``o_level_done``, ``o_done``, ``o_fsm_err``, with the state,
       position, trial and level registers of the copies as lemmas
     - ``abc pdr``, prove, unbounded. Cover with smtbmc and Yices, depth 100,
       reaches a trial that passes in one copy only at each level and the end of
       each level.
     - ``o_fail``, ``o_trial_pass``, ``o_cand_symbol``, ``o_cand_bit``. At the
       small size the decoder's schedule assertions, which ``ct_rsdec`` proves.
       At full size all schedule assertions and the rank's sorting assertions.
   * - ``ct_pair``
     - Two ``igp_dec_pair`` at the small size of the decoder pair proofs below,
       sharing the clock, reset, clear, feed valid, feed index, GMD start,
       candidate index and candidate read, each with its own masked words and
       classes
     - ``o_feed_ready``, ``o_rm_busy``, ``o_gmd_busy``, ``o_pass_done``,
       ``o_level_done``, ``o_gmd_done``, ``o_rm_clk_req``, ``o_gmd_clk_req``,
       ``o_lockstep_err``, ``o_rm_fsm_err``, ``o_gmd_fsm_err``, and the control
       registers of copy A and of the pair as lemmas
     - smtbmc with Bitwuzla, prove, k-induction, k = 4. Cover, depth 24, with any
       feed index, so that a level-2 block comes soon, reaches a symbol that
       differs between the pairs at each level.
     - ``o_gmd_fail``, ``o_trial_pass``, ``o_cand_symbol``, ``o_cand_bit``. The
       lockstep lemmas of each pair are assumed, as ``pair_lockstep`` proves them
       under the same input rules.
   * - ``ct_pka``
     - Two ``igp_pka`` with the block's program table and loop counts (320 ladder
       steps, 256 exponent bits), sharing the clock, reset, clear, zeroize, start,
       step, command, Keccak operation, lane ready, output valid, entropy
       acknowledge and work RAM grant. Each copy has its own M, label, Keccak
       output shares, entropy words and work RAM read data. In ``prove`` each
       copy's ALU is cut, so its outputs are free and differ between the copies.
       ``alu`` reads the ALU.
     - ``o_done``, ``o_busy``, ``o_lane_valid``, ``o_lane_last``,
       ``o_measure_valid``, ``o_ent_req``, ``o_wram_req``, ``o_wram_we``,
       ``o_wram_addr``, ``o_wram_wmask``, ``o_fsm_err``, ``o_clk_req``, the cycles
       that load the status, write a code, load the output register or test for a
       retry, and the control registers of the engine and its sequencer as lemmas
       (with ``alu``, the ALU's schedule and operation registers too)
     - smtbmc with Bitwuzla, prove, k-induction, k = 2, for ``prove`` and ``alu``.
       ``cover``, depth 30, reaches a drawn word, a lane and a MEASURE result lane
       that differ between the copies. ``cover_run``, depth 120 from step 90, runs a
       short program of its own (a compare, two ladder steps of two selects, a
       skipped step, a retry test and the output load) and reaches its done with
       codes and output registers that differ.
     - The values of ``o_status`` and ``o_codes``, ``o_lane``,
       ``o_measure_lane``, ``o_wram_wdata`` and ``o_out``. The engine's own
       assertions.

Each harness keeps to the unit's input rules, which the unit's own assertions
state. The RM decoder's level holds while a block is in flight, the RS decoder is
started only when it is idle or cleared, with at most 2T erasures, and the GMD
sequencer gets at most N symbols in each level's word. The cover tasks show that
these rules still allow whole decodes with different results in the two copies.

At the small size the RS decoder and GMD sequencer are read with their
simulation-only assertion blocks, so the proofs also prove the units' assertions in
both copies, except those the table names. Among them are the single-copy schedule
assertions, which give each timing output from the control inputs alone. The GMD
sequencer launches each trial one cycle after the last symbol of a level's word or
after the previous trial's done, and raises ``o_level_done`` and ``o_done`` one
cycle after the last trial of their level (``a_launch_schedule``,
``a_level_schedule``, ``a_done_schedule``). The GMD harness also asserts that the control registers of
the two copies match. These lemmas are proven with the outputs.

The formal reader refuses the sequence operators in the RM decoder's assertion
block, so the RM harness restates the three schedule assertions
(``a_fixed_latency``, ``a_feed_ready_schedule``, ``a_busy_schedule``) for copy A at
both levels and proves them. At RM(1,4) a level-1 block leaves 11 cycles after it
is accepted and the feed is ready again 4 cycles after it, and a level-2 block
leaves after 4 cycles with the feed ready again after 1.

On copies of the release 1.x RTL in which busy, done or a state change was made to
depend on a data input, the ``small`` and ``full`` tasks of each proof failed with a
counterexample.

The two-copy property is proven at both sizes. The schedule assertions are proven
at the small sizes only, because at full size the solver did not finish within five
minutes. At full size they run in the unit tests and the top-level tests. The
proofs compare port timing cycle by cycle and say nothing about power, glitches or
the clock gates.

``ct_pair`` is proven at the small size only, and it compares the clock requests
and the pair's delayed busy flags as well. While the requests still held a clock
whenever the two compare stages of its side differed, its ``prove`` task was
undecided. Induction failed on
``o_gmd_clk_req`` with a trace in which the candidate index moved without a read,
so the request followed whether the decoded symbols at two indices were equal. The
encoder moves the index with feed transfers and in the rebuild between reads, so
the block does not exclude that case. The requests now depend on control flags
only.

``ct_pka`` assumes nothing but the first reset, not even the engine's own input
rules, so it holds for any order of steps and any handshake timing. The lemmas make
the control state of both copies equal in every cycle, and the next control state
depends only on that state and the shared inputs, so the induction closes at the
block's own loop counts and covers every program and command. The program table is
mapped to logic for the proof, because a table read as a memory returns free values
at the addresses past the program, and those differ between the copies. A new
control register of the engine fails the induction until it joins the lemmas.
Timing between the engine's done and the result, such as the dispatcher's handling
of ``ERR_RETRY`` and ``ERR_FAULT``, is outside the engine and outside this proof. On
copies of the engine in which the draw waited on an entropy word bit or the program
ended early on a zero test, ``prove`` failed. The four tasks took 4 s, 15 s, 12 s and
36 s. ``cover_run`` reached its done in step 108.

Decoder pair
~~~~~~~~~~~~

The pair proofs read ``igp_dec_pair`` at the small size, with ``PAIR_DELAY`` 2. The
RM decoder is RM(1,4) with ``VALUE_W`` 8 and ``MARGIN_BITS`` 7, and the GMD
sequencer works over GF(2^4) with ``POLY`` 19, N = 12, T = 2, 3 trials a level of
erasure step 2 and ``INDEX_W`` 4. The feed index has 5 bits, enough for the 24
transfers of both passes (12 x pass + block). The RM clock, the GMD clock and the flag clock are one
ungated clock. The harness resets the pair in its first cycle and leaves reset and
clear free afterwards. It states these input rules as assumptions:

* A feed transfer is held, with its masked word, classes and index, until
  ``o_feed_ready`` takes it, unless a clear drops it.
* The feed index is the number of transfers taken since the last clear or reset
  (``pair_lockstep`` task ``nofault`` and ``ct_pair`` only).
* Nothing is fed and no word is started in the three cycles after a clear or
  reset. The block meets this, because a clear ends a command or starts a
  zeroize, and the work RAM wipe follows both. ``igp_top`` asserts the same rule
  (``a_pair_idle_after_clear``, with a settle count that reset and the pair's
  clear zero), so every top-level test checks the assumption in the block.

The rules on the GMD start and on candidate reads after done are not needed and
not assumed. The copies' own assertions are left out, because they keep to the
units' input rules, which ``ct_rmdec``, ``ct_rsdec`` and ``ct_gmd`` cover.

Lockstep (``pair_lockstep``)

.. list-table::
   :widths: 22 78

   * - Unit
     - ``igp_dec_pair``
   * - Size
     - Small, as above
   * - Property
     - ``nofault``: under the input rules the lockstep flag never leaves
       ``CODE_GOOD``. The proof carries lemmas that copy B holds the state of
       copy A two cycles back (register by register, for the RM decoder with its
       level-2 registers, the GMD sequencer, its RS decoder and the index check),
       that each copy's level register and pass pulse are those of copy A two
       cycles back and that copy A's level is its RM decoder's level, that the
       delay lines and compare stages hold the inputs and copy A outputs of the
       last two cycles, and that both copies stay at their reset values after a
       clear until copy B takes its first delayed input. ``sticky``: with the feed index free and the
       compare's difference signal cut to a free input, so that the flag can be
       set at any time, the flag stays set until reset, whatever the clear does.
       This task also proves the pair's ``a_flag_sticky``, ``a_flag_reset_only``
       and ``a_flag_on_difference``.
   * - Engine
     - smtbmc with Bitwuzla
   * - Mode and bound
     - Prove, k-induction, k = 4, for both tasks. Cover, depth 24, with any feed
       index, reaches a copy B symbol that passes the compare at each level and a
       flag set by a wrong feed index.
   * - Leaves out
     - The clock gates. Every side runs on one clock, so the proof says nothing
       about the clock requests keeping copy B running, which the ``igp_top``
       assertions ``a_rm_clock_at_feed``, ``a_gmd_clock_at_done`` and
       ``a_gmd_clock_at_read`` check in simulation. Faults, which the pair test
       injects in simulation.

Masked chi
~~~~~~~~~~

Masked chi (``keccak_chi``)

.. list-table::
   :widths: 22 78

   * - Unit
     - ``igp_keccak_chi``, the chi and cross-term logic of one z-quarter
   * - Size
     - Full size, 80 rows of five bits, one fresh bit for each AND
   * - Property
     - For every value of both input shares and every random bit, the XOR of the
       two output shares equals plain chi of the XOR of the input shares
       (``a_chi_shares``). The harness feeds the cross terms that the module forms
       straight back into its write half, because the unit writes no bit of a
       quarter between the cycle that forms its cross terms and the cycle that
       writes it.
   * - Engine
     - smtbmc with Yices
   * - Mode and bound
     - Prove, k-induction, k = 1. The harness holds no state, so the base case
       covers every input and the proof is exhaustive.
   * - Run time
     - 4 s
   * - Leaves out
     - The one-cycle pipeline of the cross terms in ``igp_keccak`` and the order of
       the quarters, which ``a_chi_shares``, ``a_cross_quiet`` and
       ``a_rand_in_form`` check in simulation, and every statement about leakage.
       A design whose shares join correctly can still leak (see Leakage tests).

Engine adder (``pka_add``)

.. list-table::
   :widths: 22 78

   * - Unit
     - ``igp_pka_add``, the carry-select adder with a prefix tree over its block
       carries, at each width the engine builds (64, 36, 32 and 16 bits)
   * - Size
     - Full size, 8-bit blocks
   * - Property
     - For every pair of operands and carry in, the sum equals the plain sum
       (``a_sum``). ``a_adders`` in ``igp_pka_alu`` checks the three ALU adders
       against the plain sum in every cycle of the simulations, and ``a_product``
       in ``igp_pka_mul`` the multiplier's product.
   * - Engine
     - smtbmc with Yices
   * - Mode and bound
     - Prove, k-induction, k = 1. The harness holds no state, so the base case
       covers every input and the proof is exhaustive.
   * - Run time
     - 1 s
   * - Leaves out
     - Timing, which ``make synth`` reports for the engine's paths.

Information flow, zeroize and ordering
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The claim that no key or response bit reaches ``o_prdata`` or ``o_hwdata`` is proved
in three steps. The cone check on the whole block shows that no register holding a
key, response bit, share, codeword, decoder value, entropy word, keystream state or
Keccak state is in the input cone of the APB outputs, once the six outcomes that
the specification makes readable are cut. It is structural, so it cannot miss a
path, but it says nothing about what the cut outcomes and the control registers in
the cone carry. For the AHB write data the check also cuts the helper's read-ahead
buffer, and the two-copy helper proof covers that buffer. It shows that the helper's
bus outputs depend on work RAM read data only in the cycle after the helper's own
granted read of a record row. The APB proof shows that the registered read data
holds a value only in the ready cycle of an accepted read. The register front end
has no input that carries a key, so a two-copy proof of it would have nothing to
vary, and the cone check takes its place.

The claim for ``o_puf_wdata`` is narrower. The complement of each SRAM readout word
is written back by design, so the SRAM response may reach the port, and the cone
check shows only that no key does, and that no RO count and no register that holds
an RO count, sum, word or class does.

Key and response cone (``key_cone``)

.. list-table::
   :widths: 22 78

   * - Unit
     - ``igp_top``, the whole block
   * - Size
     - Full size
   * - Property
     - Four tasks share one setup script, which reads the block, checks every
       listed register and cut point, and cuts the tag code, the GMD failure, the
       lockstep error, the keystream check, the PUF status and the health alert
       where their units drive them. It also cuts the engine's check codes and
       status, the register file's MEASURE result register and ``ATTEST_OUT``, as
       described below. ``apb``: neither the RO read data input
       ``i_ro_rdata`` nor any of 127 listed registers is in the input cone of
       ``o_prdata``, ``o_pready``, ``o_pslverr`` or ``o_irq``. The list holds both
       shares of the root and slot keys, the vault's lane registers, both Keccak
       state shares, both chi cross terms, the Keccak key and message shares and
       the tag register, the keystream state, the codewords of both levels, the
       encoder's skid buffers, lane shares, masked word and feed, the RM decoder
       feed, FHT and level-2 correlation registers and the GMD and RS decoder
       values with both decoded words of both decoder copies, the pair's feed and compare delay
       registers, the PUF readout and shares with their ones count and classes, the
       enrollment counts, response and lane shares, the entropy word, the mask
       generator, the work RAM read register, the RO front end's counts,
       differences, sums, compare results, tie flags and finished word and classes,
       and the engine's entropy word, lane, joined Keccak output lane and output
       registers, its ALU operands, accumulator, carries, word factor, swap mask,
       scalar and executed-scalar registers, and its multiplier's operand,
       partial product and product registers. The RO window and class 0 flags
       and the class 0 count are not cut, and none
       of them is in that cone either, so they reach software only as ``ERR_HEALTH``
       and the health alert. ``ahb``: with the helper's read-ahead buffer cut as
       well, neither the RO read data nor any listed register is in the cone of
       ``o_hwdata``. ``puf``: no share of the root and slot keys, the vault's lane
       registers, the Keccak key shares, state shares and cross terms, the Keccak
       key outputs, the key buses and the listed engine registers is in the cone
       of ``o_puf_wdata``, and neither are the RO read data, the RO registers
       above and the sequencer's raw word,
       share and ones registers, which carry RO words as well. ``attest``: of the
       listed registers, only the engine's output register ``out_r`` is in the
       cone of ``ATTEST_OUT``'s next value, which SAT on the logic between
       registers shows to be the output register whole while the load strobe is
       high, its own value while the strobe, the start clear and the zeroize flag
       are low, and zero while the start clear or the zeroize flag is high. The
       load strobe needs all nine check codes at ``CODE_GOOD``. The cone of the
       MEASURE result register holds no listed register but the engine's joined
       Keccak output lane, which reaches it only while the engine's MEASURE lane
       valid is high, and that needs the engine's operation register at
       ``PH_MEASURE``. Each listed register
       must be the output of its own flip-flops and each cut point must exist, so a
       renamed register, or a name left only as a copy of another net (which the
       cone search passes over), fails the check.
   * - Engine
     - Yosys ``select`` on the flattened design
   * - Mode and bound
     - Structural, unbounded
   * - Run time
     - 59 s to 70 s a task
   * - Leaves out
     - What the six cut outcomes and the engine's codes and status carry (each is
       a result code or alert cause of the specification), timing that reaches the
       outputs through control registers (the cone holds the control registers of
       every unit, and the constant-time proofs cover the decoders and the
       engine), that the dispatcher starts a PH_MEASURE operation only for MEASURE
       and loads ``ATTEST_OUT`` only after the ranged wipe (the attest tests),
       the sideload key ports, which carry keys by
       design, and the SRAM response on ``o_puf_wdata``, which the write-back carries
       by design. A structural cone says nothing about masking, because both shares
       of a value are listed alike. The cut of the PUF status hides any path from a
       listed register into that status, and a copy of the RTL that set the health
       status from a class bit passed the check. An RO enroll writes its raw word
       into the offset rows of the work RAM before the majority pass adds the
       codeword in place, and the check cannot tell such a row from an offset row,
       because the helper takes record rows by design (``top_ro`` compares the
       stored record with the model's).

The engine's check codes and status are cut because they are readable by design
as ``ERR_FAULT`` and ``ERR_RETRY``, and they compare d, k, s and the ladder's
points, so without the cut the whole ALU would be in the cone. ``MEASURE0`` to
``MEASURE7`` are public, and M is a hash of public values only. The engine's joined
Keccak output lane carries c_d and c_k in the other operations, so the check cuts
the MEASURE result register and shows with SAT that the lane reaches it only in a
PH_MEASURE operation. ``ATTEST_OUT`` is readable by design, and it is cut in the
same way, after the check that its cone holds the output register and no other
listed register. Each of these cuts removes the flip-flops that drive the net,
because Yosys ``connect -unset`` on these names left connected the readers that
use another name of the same net.

The lockstep error is cut because it is readable by design, as
``ALERT_CAUSE.lockstep`` and through ``ERR_FAULT``. It compares every output of
both decoder copies, so without the cut the whole decoder would be in the cone.
The check failed on this release's RTL while the decoder pair's clock requests
held a clock whenever the two compare stages of its side differed, because those
stages hold copy A's symbols, margins and candidate symbols. The decoded data then
reached the clock enables and, through the gated clocks, the APB outputs. With
the requests on control flags only, it passes without a cut of the clock requests.

The simulator runs the same checks in every engine and top-level test:
``a_attest_out_source``, ``a_attest_load_good`` and ``a_attest_out_clear``
(``dv/sva/igp_attest_sva.sv``) and ``a_measure_lane_public``
(``dv/sva/igp_pka_sva.sv``).

On copies of the release 2.1 RTL, ``attest`` failed when the engine's output was
its output register XORed with the ALU operands and when the MEASURE lane was not
gated by its valid, and ``apb`` failed when the engine's busy flag took a bit of
the executed-scalar register.

The check was run on copies of the release 1.3 RTL with one leak planted in each,
and failed on every leak but the one into the PUF status: ``o_prdata`` ORed with an
``i_ro_rdata`` bit, ``o_hwdata`` XORed with an ``i_ro_rdata`` bit and with the
class bits of the sequencer's output, a sum bit, a count bit and an output class
bit each fed into the RO front end's busy or state-check output, the RO window flag
fed into the power alert (also with the register check removed, so that the flag
check failed alone), and ``o_puf_wdata`` driven from ``i_ro_rdata``, from the raw
word and from the RO front end's output word. Earlier, copies that drove
``o_puf_wdata`` from the key bus or from a sideload key failed it too.

APB read data (``apb_prdata``)

.. list-table::
   :widths: 22 78

   * - Unit
     - ``igp_apb_regs``
   * - Size
     - Full size
   * - Property
     - ``o_prdata`` is zero except in the ready cycle of a read without error. A
       refused access pushes, pops, requests a zeroize and clears an alert cause
       never, and leaves the configuration and label registers unchanged. A push is
       refused while the command queue is full, during a zeroize and after a fatal
       alert.
   * - Engine
     - smtbmc with Yices
   * - Mode and bound
     - Prove, k-induction, k = 4. Cover, depth 10, reaches a read with non-zero
       data and a refused push to a full queue.
   * - Run time
     - 2 s and 2 s
   * - Leaves out
     - Which value each register returns (the ``regs`` test). The harness assumes an
       APB4 manager that holds its transfer until ready.

Helper write data (``helper_hwdata``)

.. list-table::
   :widths: 22 78

   * - Unit
     - ``igp_helper`` with ``igp_ahb_mgr`` and ``igp_rec_reader``, two copies
   * - Size
     - Full size, read-ahead depth 4
   * - Property
     - Both copies get the same inputs except the work RAM read data, which is
       equal only in the cycle after a granted read of rows 0 to 147 and free in
       every other cycle. Both then drive the same ``o_hwdata``, ``o_haddr``,
       ``o_htrans``, ``o_hwrite``, ``o_hburst`` and work RAM requests, and every read
       the helper makes is of a row from 0 to 147, as is every row it writes, and
       every NVM word it addresses lies in the 296-word record.
   * - Engine
     - smtbmc with Yices
   * - Mode and bound
     - Prove, k-induction, k = 3. Cover, depth 20, reaches a store beat with
       non-zero data and a fetched row written to the work RAM.
   * - Leaves out
     - What rows 0 to 147 hold when a store starts. Enrollment builds the record in
       place over the count rows, and ``top_enroll`` compares the stored record bit
       for bit with the model.

Zeroize (``vault_zeroize``)

.. list-table::
   :widths: 22 78

   * - Unit
     - ``igp_vault`` with ``igp_vault_sideload``, driven by the zeroize flag of
       ``igp_alert_pwr``
   * - Size
     - Full size, eight slots
   * - Property
     - From the second cycle of the zeroize flag until it drops, both shares of the
       root key, its pending and valid bits and both shares of the eight slot keys,
       their policies and valid bits are all zero, under any other inputs, the key
       shares, the refresh word and the root stream request driven in free. This
       meets the 64-cycle bound
       with 63 cycles to spare. While the flag is set, no sideload port carries a
       non-zero key, every sideload acknowledge is an error acknowledge and every
       clock enable is high. A sideload request that waits, or is acknowledged, in
       the first cycle after the flag drops gets an error acknowledge with a zero key
       (``a_inflight_error``), since the zeroize ends whatever the ports do. The
       start pulse marks the first flag cycle. The zeroize
       request, the state check inputs, the posted ``ERR_FAULT`` input and the
       lockstep inputs of ``igp_alert_pwr`` are all free, so the flag may rise from
       any of them.
   * - Engine
     - ``abc pdr``, and smtbmc with Yices for the cover task
   * - Mode and bound
     - Prove, unbounded. Cover, depth 40 for the longer derive of release 1.4,
       reaches a derive whose key arrives in the first flag cycle with a valid root
       and slot, a root key on the key bus and a sideload acknowledge during the
       flag, a flag of 8 cycles, a flag raised by a posted ``ERR_FAULT`` with no
       other fatal cause, a flag that drops with two requests waiting, and an
       acknowledge after the flag of a request that waited when it dropped.
   * - Run time
     - 74 s and 4 s (66 s and 6 s on the release 2.1 RTL, 46 s and 6 s with the
       requests in flight at the end, in a run of six proofs with ``JOBS=4``)
   * - Leaves out
     - The clock gate (the vault runs on the ungated clock here, and the zeroize
       wiring check covers its enable), a fault that flips vault flops directly,
       and what ends the zeroize (the wipe and dispatcher inputs are free, so the
       flag may drop in any cycle after its first).

Engine zeroize (``pka_zeroize``)

.. list-table::
   :widths: 22 78

   * - Unit
     - ``igp_pka`` with its sequencer, program table, ALU and multiplier, driven
       by the zeroize flag of ``igp_alert_pwr``
   * - Size
     - Full size, 320 ladder steps
   * - Property
     - From the second cycle of the zeroize flag until it drops, the output
       register, the ALU operands, accumulator, carries, word factor and swap mask,
       the scalar and executed-scalar registers, the multiplier's operand and
       product registers and the ALU's own empty flag are all zero
       (``a_datapath_empty``), the sequencer is idle with its program counter,
       fetched and held instruction, step count, loop registers, command and load
       registers at zero (``a_sequencer_idle``), and the engine's step state,
       entropy word, lanes, output index, done, retry flag, status (``UNIT_CHECK``)
       and nine codes (``CODE_BAD``) are at their reset values
       (``a_control_idle``). From the second flag cycle no work RAM or entropy
       request, lane, MEASURE lane or done leaves the engine (``a_quiet``). Every
       other input is free, so the flag may come in any step and any cycle of the
       program. This meets the vault's 64-cycle bound with 63 cycles to spare.
   * - Engine
     - smtbmc with Bitwuzla, and with Yices for the cover task
   * - Mode and bound
     - Prove, k-induction, k = 2. Cover, depth 24, reaches a flag whose first
       cycle meets a loaded ALU operand, a drawn entropy word, a lane in flight, a
       work RAM request and an entropy request, and a flag of two cycles.
   * - Run time
     - 8 s and 17 s
   * - Leaves out
     - The clock gate (the zeroize wiring check covers it). In the first flag
       cycle the engine may still make a work RAM or entropy request, because the
       clear does not reach its ports, to keep it off their timing paths. The work
       RAM wipe that the flag starts follows that request. The listed registers
       are named one by one, so a register added to the engine later is not
       checked until it is listed. The simulator runs the same properties as
       ``a_zeroize_empty`` and ``a_zeroize_quiet`` (``dv/sva/igp_pka_sva.sv``).

Zeroize wiring (``zeroize_wiring``)

.. list-table::
   :widths: 22 78

   * - Unit
     - ``igp_top``, the whole block
   * - Size
     - Full size
   * - Property
     - The vault's and the engine's zeroize inputs are the flag register of
       ``igp_alert_pwr``. The vault's flops run on the output of clock gate 8 and
       the engine's on that of clock gate 11, and both enables are high whenever
       the flag is set. The next value of ``ATTEST_OUT`` is zero whenever the flag
       is set, so it reads zero from the second flag cycle. The start pulse of the
       flag requests the work RAM wipe. The dispatcher's vault busy input, which
       holds its drain after the zeroize clear and its idle report to the flag, is
       low whenever the vault's control state is idle, whatever the sideload ports
       do, and the vault's clock enable is high whenever its sideload ports are
       busy.
   * - Engine
     - Yosys ``sat`` on the logic between registers, latches and memory read ports
   * - Mode and bound
     - Combinational, with every register, latch and read port output free
   * - Run time
     - 11 s (16 s on the release 2.1 RTL, 11 s with the vault busy checks)
   * - Leaves out
     - The clock-gate latch itself. Its enable is sampled while the clock is low,
       and the flag changes only at a rising edge, so the edge that ends the
       first flag cycle reaches the vault. The simulator checks the engine's
       zeroize input, its clock enable and the ``ATTEST_OUT`` clear as
       ``a_pka_zeroize``, ``a_pka_clock_on`` and ``a_attest_out_clear``.

Sideload arbiter (``sideload_arb``)

.. list-table::
   :widths: 22 78

   * - Unit
     - ``igp_vault_sideload``
   * - Size
     - Four ports
   * - Property
     - At most one acknowledge per cycle. An acknowledge answers an open request,
       once. A held request is acknowledged at most 5 cycles after its first cycle
       and after at most three acknowledges of other ports, and a lone request 2
       cycles after its first cycle.
   * - Engine
     - ``abc pdr``, and smtbmc with Yices for the cover task
   * - Mode and bound
     - Prove, unbounded. Cover, depth 12, reaches the worst case of 5 cycles and
       three other acknowledges, and a lone request.
   * - Run time
     - 2 s and 3 s
   * - Leaves out
     - Which key and error an acknowledge carries (``top_policy``). The harness
       assumes engines that hold a request and its slot until the acknowledge and
       lower it in the next cycle.

Work RAM mux (``wram_mux``)

.. list-table::
   :widths: 22 78

   * - Unit
     - ``igp_wram`` with the array replaced by a stand-in with free read data
   * - Size
     - Five clients, 256 rows
   * - Property
     - At most one grant per cycle, only to a requester, and the lowest requesting
       client wins. No grant during a full or ranged wipe, and a grant whenever a
       client requests outside one. A full wipe starts in the cycle after its
       request, writes zeros under a full mask to rows 0 to 255 in order, one per
       cycle, and ends. A ranged wipe writes zeros to the rows from its first to its
       last in the same way, reads its last row once with its done pulse and ends,
       and a full wipe request takes over from it. Only the granted client reaches the RAM port, and
       the port is idle without a grant or a wipe.
   * - Engine
     - ``abc pdr``
   * - Mode and bound
     - Prove, unbounded. There is no cover task, because the wipe after reset takes
       256 cycles before any grant.
   * - Leaves out
     - The array and its read data (``wram_macro`` and the top-level wipe checks).

AHB-Lite manager (``ahb_mgr``)

.. list-table::
   :widths: 22 78

   * - Unit
     - ``igp_ahb_mgr``
   * - Size
     - Full record of 296 words, 18 INCR16 bursts and one INCR8
   * - Property
     - A data phase runs only behind an accepted address, until ``i_hready``.
       ``o_htrans``, ``o_haddr``, ``o_hburst`` and ``o_hwrite`` hold while
       ``i_hready`` is low, except for the IDLE of an ERROR response. Each burst opens
       with NONSEQ at ``NVM_BASE`` plus 64 bytes per completed burst, in order, with
       its own burst type, and each SEQ beat steps by one word within the burst
       length. BUSY never appears. A burst is restarted at most ``BUS_RETRY.limit``
       times, a transfer fails only after one more ERROR, and a transfer that ends
       without error moved all 19 bursts. Every address phase lies in the 296-word
       record. Write data is non-zero only in the data
       phase of a write, and is zero for every beat accepted after a clear.
   * - Engine
     - smtbmc with Yices
   * - Mode and bound
     - Prove, k-induction, k = 4. Cover, depth 40, reaches a restart after two
       ERRORs, a failed transfer, the second burst and a drained write.
   * - Leaves out
     - Progress under wait states, since a subordinate may hold ``i_hready`` low
       for ever. The harness assumes a subordinate that answers IDLE at once and
       gives ERROR in two cycles, and settings that hold while a transfer runs.

Command and result queues (``queue_order``)

.. list-table::
   :widths: 22 78

   * - Unit
     - ``igp_cmd_queue`` and ``igp_result_queue``
   * - Size
     - Four entries each
   * - Property
     - An entry picked by the solver stays queued behind exactly the entries pushed
       before it and shows at the head with the data it was pushed with, so entries
       leave in push order and none is lost or duplicated. Count, full and empty
       follow a reference count, and a flush empties the command queue.
   * - Engine
     - smtbmc with Yices
   * - Mode and bound
     - Prove, k-induction, k = 4. Cover, depth 16, reaches a full queue with the
       picked entry last and its pop in the cycle of a push.
   * - Run time
     - 23 s and 2 s
   * - Leaves out
     - A push into a full queue and a pop from an empty one, which the harness
       excludes. The front end refuses such a push (``apb_prdata``), and the
       dispatcher pops only a waiting command.

PUF power
~~~~~~~~~

PUF off-time (``puf_off_time``)

.. list-table::
   :widths: 22 78

   * - Unit
     - ``igp_pwr_hs``, the power handshake of one domain, behind the block's clock
       gate (``igp_cg`` with the latch model ``igp_cg_cell``). The PUF sequencer
       holds one instance for the PUF SRAM and one for the RO array, with the same
       configuration fields and the same clock, so the proof holds for
       ``o_puf_pwr_req`` and ``o_ro_pwr_req``.
   * - Size
     - Full size
   * - Property
     - After reset and after every fall of the request, whatever its cause, the
       request rises only once the synchronized acknowledge and the request have
       been low for ``PWR_OFF`` cycles in a row of the ungated clock, whether or
       not the handshake's clock ran in them (``a_off_time``). ``PWR_OFF`` is the
       value in the cycle before the rise. In every cycle with the synchronized
       acknowledge high the handshake's clock takes the edge at its end, and the
       off count is zero after it (``a_ack_seen``), so an acknowledge high for a
       single cycle restarts the off-time. The harness counts the cycles behind a
       two-flop synchronizer of its own on the ungated clock. The handshake's
       synchronizer runs on the ungated clock and the rest of it on the gate's
       output, whose enable is the handshake's clock request, its busy flag, its
       start, its clear, reset or a free wake, as at the top level, where the
       sequencer's other wake terms take the place of the free wake. The clock
       stops in every cycle that none of them holds it open. ``i_start``,
       ``i_release``, ``i_clear``, the wake, the configuration and reset come from
       flops of the ungated clock and are free after the first cycle, in which reset
       is held, and the acknowledge is free in every solver step, so a readout may
       end, time out or be cleared in any cycle and the acknowledge may rise and fall
       while the clock is stopped.
   * - Engine
     - smtbmc with Yices, with ``multiclock on``. Every solver step is one phase of
       the ungated clock, which ``puf_off_time_clock.v`` toggles on the global
       clock, so a cycle takes two steps.
   * - Mode and bound
     - Prove, k-induction, k = 40 steps (20 cycles). Cover, depth 80 steps, reaches
       a second rise, a rise after a drop by a clear, one after a drop by reset, one
       at the exact limit, and one whose off-time follows a one-cycle acknowledge
       that came with the handshake's clock stopped in the cycle before.
   * - Run time
     - 1 s and 3 s
   * - Leaves out
     - The sequencer around the handshake. The library clock gate of the layout
       flow is replaced by the latch model, as in simulation.

Four lemmas close the induction. The state is one-hot (``a_state_onehot``), the
request is high exactly in ``H_WAIT_ACK``, ``H_SETTLE`` and ``H_ON``
(``a_req_state``), both synchronizers agree (``a_sync_match``), and the handshake's
off count never exceeds the harness count (``a_count_ahead``). ``abc pdr`` did not
finish in 850 s on an earlier sequencer-level harness, so the prove task uses
k-induction. The cover task does not single out a rise after a release or after a
falling-acknowledge timeout, and the unbounded proof holds for them as for every
other fall.

The earlier harness ran the whole handshake on an ungated clock, so it could not see
an acknowledge edge while the sequencer's clock is stopped. On the handshake of
revision ``63178f7``, whose synchronizer ran on the gated clock, the present harness
fails: the prove task fails its base case at step 3 on ``a_sync_match``, and a
bounded run of ``a_off_time`` alone fails at step 11. In that trace ``PWR_OFF`` is 0,
so the off-time is over and the clock stops after reset, the port's acknowledge is
high for one cycle and missed, and a start with ``PWR_OFF`` at 3 raises the request
after 2 low cycles. On copies of the present handshake in which the clock request
left out the synchronized acknowledge, the acknowledge did not restart the count, the
off-time check was always true, the limit was two cycles short, or reset set the
count to its maximum, the prove task failed, on ``a_ack_seen``, on ``a_ack_seen`` and
``a_count_ahead``, on ``a_off_time`` twice and on ``a_count_ahead``.

RO measurements
~~~~~~~~~~~~~~~

RO measurement rule (``ro_meas``)

.. list-table::
   :widths: 22 78

   * - Unit
     - ``igp_puf_ro``, the RO front end, with its class module
   * - Size
     - Two groups of two pairs (``prove``, ``cover``) and of four pairs
       (``prove_four``). The block has 32 pairs a group.
   * - Property
     - Watched at the RO port by counters of the harness: a run lasts exactly
       2^e cycles of the gate length taken at the start, clamped as the front end
       clamps it, unless a clear cuts it (``a_run_length``, ``a_run_bound``); a
       pair is read only after the stop time of a measurement and while powered
       (``a_read_stop``, ``a_read_powered``), never in a run cycle
       (``a_run_cs_apart``); each pair is read once a measurement, in order, and
       all of them before the next run, which waits at least a cycle after the last
       read (``a_read_order``, ``a_reads_complete``, ``a_gap``); the group holds
       from the run's rise to the read of the last pair (``a_group_stable``).
       Reset is held in the first cycle, and every input is free afterwards.
   * - Engine
     - smtbmc with Yices
   * - Mode and bound
     - Prove, k-induction, k = 3, closed by lemmas that tie the front end's timer
       and read pointer to the harness counts state by state. Cover, depth 1,040
       from step 1,025, with the inputs fixed to one reconstruct at the shortest
       gate, reaches the read of the last pair.
   * - Run time
     - 1 s, 2 s and 58 s in the CI run of release 1.4
   * - Leaves out
     - The counts, differences, sums, classes and tie bits, which the ``puf_ro``
       and ``puf_ro_small`` unit tests check. The front end's own assertions are
       not read, as the proof reads the design as synthesis does. ``abc pdr`` had
       not finished after 600 s.

Mutants
-------

The mutants are deliberate one-line test bugs, each planted by ``make mutants`` in a
copy of the committed tree and run against the test that its row names. A row counts
as caught only when its test builds and then fails on a check, an assertion or the
testbench's cycle watchdog. You run the rows of the enabled units with ``make
mutants`` and every row with ``make mutants-all``, and ``python3 dv/mutants/run.py
--check --all`` finds the line of every row without running it. The table
(``dv/mutants/table.csv``), the draw commands, the waivers, the history of every row
that moved, left or survived and the results of each release are kept in
``dv/mutants/README.rst``. The directed rows of the leakage tests are described
under Leakage tests above.

Each row runs its test in the simulator first and counts as caught there when a check
fails at a simulation time. Otherwise the test runs in Verilator, and a failure there
catches the row. A row that survives both needs a new check or a proof that it is
equivalent to the design, and at most two rows may be waived. A proof is a miter
from ``dv/mutants/equiv``, run in SymbiYosys on a copy of the tree that holds the
design and the mutated module side by side, or a Yosys script there that pairs the
nets of both modules and proves every pair. You run one with ``python3
dv/mutants/prove.py ROW``. ``run.py`` runs the proof of every surviving row that has
one, and such a row counts as equivalent only when its proof passes in the same run.

Release 2.1 moved 25 rows with the attest changes, and M31 left the table, because the
registered APB address decode replaced its address compare with a select bit. Two of
the moved rows carry a new text for the same fault (M63 on the renamed window error
input, M72 on the vault's control call with one argument a line). Eighteen rows (M107
to M124), nine of them in control logic, were drawn over the lines changed since
release 2.0: sixteen over the engine's control, the register front end, the Keccak
unit, the vault and the top, and two over the attest sequencer, which the first draw
had missed. Four more rows (M125 to M128), two of them in control logic, were drawn
over the engine's arithmetic unit, multiplier and adder once their retiming was final.
The program table is never drawn. The engine's rows run against its unit test
``pka``, which takes about 45 s in the simulator and 1 to 5 minutes in Verilator,
depending on the load.

Four new rows survived their first run. M114 and M122 are equivalent and proved so.
M114 takes the exponent bit at the old count in the one cycle after a loop end, a
fetch cycle in which nothing reads the bit, and its miter proves it in about 1 s.
M122 changes a row index whose two bits are the same for both expressions, and its
Yosys script proves all 12,192 paired nets of the engine in about 46 s. M117 stops a
write of ``PWR_SETTLE`` from clearing bits and survived, because the register test
had no partial-strobe or bit-clearing write of ``PWR_SETTLE``, ``PWR_TIMEOUT``,
``PWR_OFF`` or ``BUS_RETRY``. The register test now writes each of them full, one
byte at a time and zero, and catches M117 in the simulator. M126 keeps the
multiplier's output register over a clear or a zeroize for one cycle and survived,
because no CI run cleared or zeroized the engine while the multiplier held data.
``pka`` now zeroizes and clears the engine in its first multiplication and checks
every data register in the next cycle, and catches M126 in the simulator. M97 now
counts as proved by its miter in every run, so M22 is the only waived row. Before
those two tests, ``make mutants JOBS=4`` ran all 113 rows on the release 2.1 RTL in
10 min 14 s on the 8-core machine, shared with other runs at a load average of 12 to
17, and it failed on M117 and M126.

The mend of the zeroize drain and the off-time moved 13 rows, none of which left the
table, and two rows were drawn over its changed lines, which held only two lines that
the draw could take. M130 makes the vault report its control state busy when it is
idle, holds every zeroize in its drain and is caught by ``top_zeroize``. M129 drops
the Keccak unit's and the RM decoder's busy flags from the dispatcher's unless both
are high, and it survived ``regs``. It is equivalent in the block, because neither
unit is busy where the dispatcher reads the flags, in idle and in the drain after a
zeroize clear. The top level asserts that (``a_kc_rm_idle_in_wait``), and the miter
``equiv/M129.sv`` proves the row equivalent under it by k-induction in about 12 s.
``make mutants JOBS=4`` then ran all 115 rows on the mended RTL in 6 min 58 s, and the
target passed with the results below.

.. list-table:: Mutant results of release 2.1
   :header-rows: 1
   :widths: 60 40

   * - Rows
     - Count
   * - In the table
     - 115
   * - Caught in the simulator
     - 110
   * - Caught only in Verilator
     - 0
   * - Proved equivalent in the run (M97, M114, M122, M129)
     - 4
   * - Waived as equivalent (M22)
     - 1
   * - Not caught
     - 0

.. list-table:: What catches each row
   :header-rows: 1
   :widths: 18 44 38

   * - Test
     - Rows
     - Caught by
   * - ``regs``
     - M01, M09, M10, M11, M14, M54, M55, M57, M58, M63, M64, M82, M83, M84, M92,
       M93, M94, M95, M104, M105, M107, M115, M116, M119, M120, M121, M123, M124
     - Start sequences, results, the window and wipe checks, the APB error, read
       and strobe checks, ``a_step_change_ends`` (M57), ``a_lockstep_cause`` (M64),
       ``a_quiet_when_idle`` (M84, M123), ``a_secret_clear_in_kdf`` (M92) and
       ``a_one_stage`` (M93 to M95)
   * - ``enroll``
     - M02, M03, M13, M20, M23, M25, M26, M28, M33 to M40, M46, M48, M49, M51, M52,
       M90, M98, M99, M101
     - Lanes and timing against the model, the cycle watchdog (M03, M38, M48) and
       the sequencer and engine assertions, such as ``a_hold_no_wrap`` (M25, M35,
       M90) and ``a_pads_written`` (M99)
   * - ``encoder``
     - M74, M75, M88, M96, M102, M103
     - Codewords and lanes against the model, ``a_last_valid`` (M74), the
       testbench's ``a_ent_hold`` (M96) and the cycle watchdog (M102)
   * - ``encoder_leak``
     - M69, M70
     - The refresh word check of every lane
   * - ``keccak``, ``keccak_leak``
     - M04, M07, M76, M80, M111, M118, and M67, M68
     - ``a_chi_shares`` (M76, M80), ``a_done_formed`` (M111), the vault's one-hot
       check (M118), the busy and working cycle checks and the t-test
   * - ``pka``
     - M108, M109, M110, M112, M113, M125, M127, M128
     - Status, codes, lanes and outputs against the model, the done and lane checks
       outside a step, ``a_wipe_clears`` (M110), the hash done watchdog (M113),
       ``a_mul_chain_steps`` (M125) and ``a_move_step`` (M128)
   * - ``keystream``
     - M73, M77, M78, M89
     - The flag checks and ``a_seed_words_max`` (M73)
   * - ``helper``
     - M21, M50, M62, M65
     - The tag and header checks and ``a_data_phase_in_burst`` (M21)
   * - ``pair``
     - M59, M60
     - ``a_flag_on_difference`` (M59) and the fault-free lockstep check (M60)
   * - ``puf_ro_small``
     - M42, M43, M44
     - The state and word checks and ``a_slot_zero`` (M43)
   * - ``rmdec``, ``rsdec``, ``gmd``
     - M19, M32, M87, and M12, M27, M100, M106, and M91
     - Results against the model, ``a_load_stage`` (M32), ``a_wait_behind`` (M87)
       and ``a_clear_zeroes`` (M106)
   * - ``top_reconstruct``, ``top_policy``, ``top_zeroize``, ``top_wipe``
     - M05, M24, and M17, M72, and M71, M130, and M53
     - ``a_gnt_progress`` (M05), the entropy stream running out (M24), the fatal
       alert check (M17), ``a_lane_in_stream`` (M72), ``a_zeroize_no_ack_key`` (M71),
       the zeroize wait (M130) and ``a_idle_zero`` (M53)
   * - ``wram_macro``
     - M29
     - The macro model's pin check
   * - ``top_derive_leak``, ``top_derive_refresh``
     - M85, M86
     - The toggle check of lane B and the repeated share words
   * - ``encoder``, ``pka``, ``regs``
     - M97, and M114, M122, and M129
     - Not caught, proved equivalent in the run
   * - ``regs``
     - M22
     - Not caught, waived as equivalent, with the reason in the table
   * - ``regs``, ``pka``
     - M117, M126
     - The strobe checks of the power and bus retry registers (M117), and the zero
       check of the engine's registers after a zeroize and a clear in its first
       multiplication (M126)
