Design review
=============

The architecture plan was reviewed before design work began, and a second review
of the plan followed. Each finding below was worked through a concrete case. The
table keeps the failing case, its severity, the fix and the test or run in this
repository that covers it. Rows DR-8 to DR-12 come from the second review, and
rows from DR-13 on from a review of the landed RTL. Rows AA-1 to AA-4 come from the
review of the anti-aging plan before its design work, and R-5 from a review of the
landed dispatcher. Rows RO-1 to RO-4 and R-6 come from the review of the
ring-oscillator plan before its design work, rows DD-1 to DD-5 from the review
of the duplicated decoder plan before its design work, rows MK-1 to MK-5 from
the review of the masked Keccak plan before its design work, rows GC-1 to GC-3
from the review of the generalized concatenated code of release 2.0, and rows AK-1
to AK-5 from the review of the attestation key pair of release 2.1 before its design
work. Rows R-7 and R-8 come from a review of the landed release 2.1 RTL. A covering run
marked *planned* does not exist yet, and the known-issues list carries it.

.. list-table::
   :header-rows: 1
   :widths: 7 35 8 25 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-1
     - Enrollment builds the record in place over the one-count rows. With the
       offsets and classes as two separate regions, the class bits of the first
       word pair land on row 88 while rows 77 and up still hold unread counts, so
       later majorities and classes come from overwritten counts.
     - high
     - Record laid out per RS symbol (rows 4 + 6j to 9 + 6j) and counts
       pair-interleaved (rows 72 + 10j to 81 + 10j), so row 9 + 6j stays below
       the next unread count row 82 + 10j.
     - ``top_enroll`` compares the NVM record with the model bit for bit. An
       assertion in ``igp_enroll`` checks every record write address against the
       first unread count row.
   * - DR-2
     - Zeroize with a reconstruct running and four commands queued would have to
       post five aborted results into a four-entry result queue, losing outcomes
       or stalling on software.
     - high
     - Zeroize posts no result. It reports a status bit, an interrupt and the
       number of discarded commands.
     - ``top_zeroize`` with full command and result queues and zeroize in
       mid-decode, and ``regs`` (register front end test).
   * - DR-3
     - The vault clear came after the abort and flush, and one 16-beat burst with
       three wait states takes 64 cycles, so the clear had no bound.
     - high
     - The vault is cleared in the first zeroize cycle, and nothing waits for the
       bus.
     - ``top_zeroize`` with zeroize in mid-burst under NVM wait states, and
       ``top_fault``, which finds the vault empty 3 cycles after a forced fault.
       ``make formal`` proves the bound (``vault_zeroize``: the vault is empty from
       the second zeroize cycle) and the wiring of the clear (``zeroize_wiring``).
   * - DR-4
     - A fault that breaks the vault FSM's one-hot state raises the fatal alert,
       which requests zeroize, but the clear was a sequence of that same FSM.
     - high
     - The clear is a direct clear on the vault registers, driven by the zeroize
       flag, and passes through no FSM.
     - ``top_fault`` forces each vault state copy and a dispatcher state copy for
       one cycle and checks the fatal alert, an empty vault and error acknowledges
       within 64 cycles.
   * - DR-5
     - HMAC needs the record digest after the KDF has reset the only Keccak state,
       and the outer hash needs the inner hash after another reset. No unit held
       either value.
     - high
     - A 256-bit message register in the Keccak unit holds the digest and then the
       inner hash.
     - ``keccak`` checks HMAC-SHA3-256 against the cryptography package.
       ``top_reconstruct`` and ``top_flip`` check the tag end to end.
   * - DR-6
     - With only the two FHT buffers, the next symbol's ten work RAM reads would
       have 8 cycles.
     - medium
     - A feed buffer holds the next symbol's 384 bits while the current symbol
       decodes.
     - ``rmdec`` checks 24 cycles per block at level 1 and 4 at level 2 over
       back-to-back blocks of RM(1,6).
   * - DR-7
     - A one-cycle top-two of 16 values after a butterfly takes about 12 ns at the
       slow corner, over the 12.5 ns period with no margin.
     - medium
     - The top-two tracker is pipelined.
     - ``make synth-rmdec`` and ``make synth`` time the tracker at the slow corner
       before layout. In release 2.0 ``make synth`` gives 2.333 ns of slack at
       12.5 ns inside it and 0.649 ns on the path into it from ``i_rst_n``, in both
       decoder copies. ``make synth-rmdec`` was not run on release 2.0.
   * - DR-8
     - Sixteen readouts tie at eight ones for about 3% of cells at a mean error of
       0.15. A fixed tie rule gives those cells a known value, and a class that
       holds only the tie count marks them in the public record, revealing bits of
       the codeword.
     - high
     - A tie takes a fresh entropy bit, and the class boundaries are symmetric
       about eight ones, so a class says nothing about the majority value.
     - ``top_enroll`` (record equal to the model, which takes the same tie words).
       The model self-test checks the class table's symmetry.
   * - DR-9
     - A derive about to write its slot when zeroize clears the vault writes the
       slot one cycle later and sets it valid again. A check that the vault is
       empty within 64 cycles passes anyway, and the vault clock may be stopped
       when the clear arrives.
     - high
     - The zeroize flag holds the vault clear and the vault clock enable from the
       first zeroize cycle until the wipe ends, and the vault takes no load while
       it is set.
     - ``top_zeroize`` (zeroize just before a derive writes its slot). Vault
       assertions that no load happens while the flag is set. ``make formal``
       (``vault_zeroize``) proves the vault empty under any inputs, and its cover task
       reaches a derive whose key arrives in the first zeroize cycle.
   * - DR-10
     - The power-switch acknowledge is asynchronous. Sampled directly by the
       one-hot sequencer FSM it can set two state flops or none, raising a false
       fatal alert and zeroize.
     - high
     - The acknowledge passes through the synchronizer wrapper before any FSM or
       counter uses it.
     - The testbench's power switch moves both acknowledge edges in 0.1 ns steps
       against the clock in every top-level test that powers the SRAM
       (``top_enroll``, ``top_reconstruct``, ``top_power`` and others).
   * - DR-11
     - Reset in the middle of a command leaves response shares (or unmasked
       enrollment counts) in the work RAM macro, which reset does not clear.
     - high
     - After every reset the work RAM is wiped before the first command starts.
     - ``top_fault`` resets in mid-enroll and in the reconstruct window and finds
       none of the 256 work RAM rows set after the wipe, which lasts at least 256
       cycles with no PUF, AHB or entropy request before it ends. ``top_reset``
       checks the wipe status after reset and a wipe of at least 248 cycles.
   * - DR-12
     - A derive that replaces a valid slot while its engine keeps requesting could
       deliver the old key to the new port, or a key that is part old and part new.
     - medium
     - Key, policy and valid bit of a slot change together in one cycle at the end
       of the derive.
     - ``top_policy`` (slot replaced under continuous sideload requests).
   * - DR-13
     - APB read data were combinational from the address. The path from
       ``i_paddr`` through the read mux to ``o_prdata`` has 2.5 ns less the clock
       uncertainty between the two port budgets, and ``make synth`` met it by
       0.01 ns before layout, so wires and port buffers would break it. Every other
       APB input also reached ``o_pready`` or ``o_pslverr`` in the same cycle.
     - high
     - The access is registered at the end of its first access-phase cycle, and
       ``o_prdata``, ``o_pready`` and ``o_pslverr`` come from registers, with the
       same wait state as before. Only ``i_rst_n`` still reaches ``o_pready`` and
       ``o_pslverr`` directly, for the reason the specification gives.
     - ``regs`` changes each APB input for one time step in both access cycles and
       checks that the outputs hold. It fails on the combinational read path.
       ``make synth`` fails on any other path from an input port to an output port.
   * - DR-14
     - The clock gate was a latch and an AND gate. Synthesis mapped them to two
       separate cells, whose gating check was met by 0.10 ns only without the clock
       uncertainty, and layout would have had to keep each pair together and
       balance the clock to both.
     - medium
     - For synthesis and layout the wrapper ``igp_cg`` instantiates the library's
       integrated clock gate ``sg13g2_lgcp_1``, selected by the define
       ``IGP_SG13G2`` in the implementation file list ``rtl/igp_sg13g2.f``. The
       simulators, lint and ``make elab`` keep the latch model.
     - ``make synth`` fails unless the netlist holds 11 integrated clock gates and
       no latch, and reports the gating check of their enables.
   * - DR-15
     - The reconstructed response outlived the KDF. After window stage 2 shares A
       and B stayed in work RAM rows 268 to 443, and the decoded word and c_m in
       unit registers, through stages 3 and 4 and the post. After an enroll's
       majority pass the unmasked counts in rows 268 to 511 and the codeword c
       stayed through the header, digest, HMAC, tag and NVM store, for as long as
       the NVM's wait states and retries made it.
     - high
     - When the KDF client is done, the dispatcher clears every unit that holds
       r, its shares, its counts, c, c_m or the decoded word and starts a ranged
       wipe of the share or count rows, which reads a wiped row back at its end.
       Unit assertions check that a clear zeroes those registers, the work RAM
       asserts that a ranged wipe writes every row of its range, and the top level
       asserts both bounds and that no NVM write starts during the wipe.
     - ``top_wipe`` checks every register and row of the design guide's secret
       state table against the bounds in the interface specification, in an enroll
       (rows 148 to 255) and in reconstructs that pass and fail their tag (rows 148
       to 241), the lane share registers of the encoder and the enrollment engine
       included. ``top_window_done`` checks the same bounds with a done of the KDF,
       the HMAC or the tag check stopped or delayed. It failed on the RTL before the
       fix. The assertions run in every top-level test.
   * - AA-1
     - A reconstruct's request falls after its dwell, the acknowledge stays high past
       ``PWR_TIMEOUT``, the command fails and the next queued reconstruct powers up a
       few cycles after the acknowledge finally falls. The off-time was waited only
       at the normal end of a readout, so the SRAM still holds the complement, the
       readout is close to the complement of r and the command ends with
       ``ERR_TAG``. A zeroize or reset in the write phase or the dwell fails the same
       way.
     - medium
     - The off-time is part of the power handshake. A counter that only reset
       restarts, and no clear touches, counts the cycles with the acknowledge and
       the request low, and the request rises only once it has reached ``PWR_OFF``.
       The specification states the SRAM retention that the ``PWR_OFF`` reset value
       assumes, and the SRAM model of the testbench retains its contents for a set
       time.
     - ``top_age_abort``: a falling-acknowledge timeout after a dwell of 500, a
       zeroize in the write phase and one in the dwell, and resets in the write
       phase, each followed at once by a reconstruct that must load the model's root
       with the SRAM model's retention below the ``PWR_OFF`` in force. The SRAM
       model fails any rise inside the off-time in every test. The sequencer's
       ``a_rise_after_off`` assertion and the ``off_after_*`` cover points.
   * - AA-2
     - The write data register returns to zero around each write, so it toggles
       2 x (32 - HW(w)) bits per word, a first-order leak of every word's Hamming
       weight on the port.
     - medium
     - Not masked. The raw capture register and the health test's count of ones
       expose the same weight, so masking the write port alone would remove no
       leak. The specification names the raw capture and write data registers as
       the two places that hold a word unmasked, and the known issues list the
       leak.
     - The key cone check lets the response reach ``o_puf_wdata`` and fails on any
       key bit there (``make formal``). ``top_wipe`` checks that the write data
       register is zero from the response wipe bound on.
   * - AA-3
     - Software writes ``AGE_CTRL`` while an enroll runs. As a configuration
       register it would be refused, yet the plan let a write in mid-readout take
       effect at the next readout, so readouts of one enroll could differ.
     - low
     - ``AGE_CTRL`` is a configuration register, refused with ``PSLVERR`` while a
       command runs, so every readout of a command uses the value it started with.
     - ``regs`` checks the refusal and that the register keeps its value.
       ``top_age`` writes it in the reads of the third readout and in the dwell of
       the eighth readout of an enroll, and checks ``PSLVERR``, the read-back and
       every write and dwell of all 16 readouts against the model.
   * - AA-4
     - The planned test of a falling-acknowledge timeout in the dwell cannot happen,
       because the request falls only when the dwell ends.
     - low
     - The test is a falling-acknowledge timeout after a nonzero dwell.
     - ``top_age_abort`` holds the acknowledge high after a dwell of 500 until
       ``PWR_TIMEOUT`` passes, expects ``ERR_POWER`` and then a reconstruct that
       passes.
   * - R-5
     - The dispatcher's step sequencer mapped a unit status to a result with one
       function whose ``default`` arm returned ``OK``. A unit status corrupted to one
       of the three unused codes therefore posted ``OK``, and an enroll whose readout
       ended that way reported success without writing a record.
     - high
     - A separate map for the PUF sequencer and for the helper manager, each of
       which returns ``ERR_FAULT`` for any code outside its own set. The dispatcher
       asserts that each unit reports only its own codes.
     - ``top_status_fault`` forces four-bit codes outside each unit's set
       (``4'b0000``, ``4'b1111``, ``UNIT_OK`` with one bit lost and codes of the other
       unit only) into the PUF status in reconstruct readouts and an enroll readout,
       and into the helper status in record fetches, in the enroll header, digest
       and tag steps and in a reconstruct's digest. Each must post ``ERR_FAULT`` with
       no root key and no key on any port. On the RTL before the fix every forced
       code posted ``OK``. ``regs`` returns codes outside each unit's set, and codes
       of the other unit, from its unit models.
   * - RO-1
     - Every oscillator runs at one frequency. With the measurement noise each bit is
       a coin flip, so the majority weight passes the bias test, no word is stuck
       and every count is in its window. The enroll would post ``OK`` with a record
       of noise, and every later reconstruct would fail. Running the word tests on
       each measurement instead would fail every healthy enroll, because the
       measurements of one group are alike.
     - medium
     - An RO enroll fails when more than ``RO_CTRL.class0_max`` bits (563 at reset)
       have class 0. The bias and stuck-word tests run once, on the 176 majority
       words.
     - ``top_ro_health`` enrolls an all-equal array with the noise on and expects
       ``ERR_HEALTH``, and a healthy device with the limit lowered to one below its
       class 0 count, whose ties alone stay within the limit. ``puf_ro_small``
       checks the limit over and at its value.
   * - RO-2
     - At e = 9 the class 0 to 1 boundary is under one count, so class 0 means
       S = 0, and with ties going to 0 the public record reveals those response
       bits. At e = 8 about 660 single-measurement ties per reconstruct go to 0 and
       most healthy reconstructs fail the lower limit of the bias test.
     - medium
     - An enroll tie takes a fresh entropy bit and class 0, from one tie word per
       group drawn whatever the data, in the entropy order. ``RO_CTRL.gate`` is
       bounded to 10 to 12 and a write outside is refused.
     - ``top_ro`` enrolls at e = 10 with ties and checks the record, and so the tie
       bits, against the model's entropy order, and the entropy words against
       their order. ``regs``, ``top_ro`` and the ``apb_prdata`` proof check the
       gate refusal.
   * - RO-3
     - Thresholds as integers scaled by 2^e cannot express boundaries near 0.002 to
       0.01 counts per gate cycle, and a count window in absolute counts would fail
       every RO command after a change of the gate alone.
     - medium
     - Thresholds and window are unsigned fixed point per gate cycle with 16
       fraction bits, compared exactly as \|S\| x 2^16 >= T x 2^e.
     - ``top_ro`` reconstructs at e = 11 and 12 from a record enrolled at e = 10.
       ``puf_ro_small`` checks counts and sums on the exact boundaries. The model
       test recomputes the reset thresholds from lambda = 0.0378.
   * - RO-4
     - Making ``ERR_FAULT`` fatal changes the SRAM path: the released specification
       set no alert cause for it, no fatal cause bit was named for it, and
       ``DISCARDED`` was undefined for a command that posted ``ERR_FAULT`` and is
       still in its wipe.
     - low
     - R-6 is its own change. ``ALERT_CAUSE`` gains the fatal cause ``fault``, the
       specification rewrites the ``ERR_FAULT`` row and the timed-window paragraph,
       and ``DISCARDED`` counts only commands that have not posted their result.
     - ``regs`` checks the fault cause, the fatal alert within four cycles of the
       result, the zeroize, ``DISCARDED`` without the posting command and the
       refused pushes. ``top_status_fault`` does the same at the ports.
   * - R-6
     - A unit status outside its set posted ``ERR_FAULT`` and the next command ran,
       so a fault that corrupts a status left the block usable and silent.
     - medium
     - A posted ``ERR_FAULT`` sets the fatal cause ``fault``, which zeroizes the
       vault and refuses commands until reset.
     - Same as RO-4.
   * - DD-1
     - The re-encode reads the 44 candidate symbols in window stage 2, after the
       GMD sequencer's done, when its busy flag is low. With the decoder gates open
       only two cycles past copy A's busy, copy B and the comparator would get no
       clock edge for those reads, so a flip of copy A's decoded word after done
       would give ``ERR_TAG`` with no lockstep error, repeatable at will. A fault
       campaign that ended each run at done would miss it too.
     - high
     - Each candidate read is a wake term of the GMD gate, and the pair holds its
       clock request for two cycles after the last read. An assertion in
       ``igp_top`` checks that both decoder clocks run whenever a copy A output is
       used and for two cycles after. Campaign runs include the 44 reads, with flips
       after done.
     - ``top_pair_fault`` flips a bit of copy A's level-1 decoded word at
       candidate read 10, in the last of the 47 blocks that the rebuild reads, and
       expects ``ERR_FAULT`` with the ``lockstep`` cause. The clocking assertions in
       ``igp_top`` run in every top-level test. The ``pair`` campaign lands flips
       after the GMD done in the 47 candidate reads of both decoded words and
       deposits copy A's GMD done in the pauses between them, and ``make
       pair-campaign`` flips every bit of both decoded words.
   * - DD-2
     - Copy A's input registers and copy B's first delay stage take the same feed
       nets at the same clock edge. A glitch that makes that edge miss a new feed
       row leaves both copies on the stale row two cycles apart, every compared
       output agrees, and the result is an ordinary ``OK`` or ``ERR_TAG`` that can
       be repeated.
     - medium
     - Each feed transfer carries its symbol index from the encoder, and each copy
       checks it against its own count of accepted transfers. A difference sets
       the lockstep error.
     - ``top_pair_fault`` gives the block offered after transfer 12 the index of
       the block before it and the block after transfer 25 the index of the block
       after it, does the same across the pass boundary (after transfers 46 and 47)
       and inside level 2 (after transfer 70), and each reconstruct posts
       ``ERR_FAULT`` with the ``lockstep`` cause. ``top_pair_idle`` flips the
       transfer count of either copy while idle and the next reconstruct is caught.
   * - DD-3
     - A campaign of 2,000 uniform single-bit draws over the pair's flip-flop bits
       leaves most bits unflipped, and random cycles rarely land while a value is in
       use, so "no silent run" could pass with DD-1 in place. A check of the bit
       count only shows that the target list is complete.
     - medium
     - The campaign in CI flips every register at least once. A separate target
       flips every bit at least once, at a cycle at which its register's value is
       still used in the fault-free run, in at least 20,000 runs. Both fail if a
       register or bit has no run.
     - The ``pair`` test in CI (2,000 runs, every register) and ``make
       pair-campaign`` (at least 20,000 runs, every bit in a cycle in which its
       value is still used). Both check the target list against the pair's
       flip-flop bit count and fail on a register or bit without a run.
   * - DD-4
     - With the decoder duplicated, the weakest point is the final decision. One
       upset of a single tag-match flop before stage 4, on a record that fails its
       tag, would promote a root key built from a wrong response and post ``OK``.
       The one-bit window fault record could be erased the same way.
     - high
     - The tag match, the window fault record and the schedule check are each two
       complementary bits in the flop wrapper. The match comes from two separate
       224-bit compares. The root is promoted only when every code holds its good
       value, and any other value posts ``ERR_FAULT``.
     - ``top_window_code`` forces each code to ``2'b00`` and ``2'b11`` on a record
       that fails its tag and on a good one, and all twelve post ``ERR_FAULT``.
       ``top_status_flip`` flips every bit of both unit status registers at their
       handoff.
   * - DD-5
     - In idle the decoder clocks are stopped. With the comparator and the flag
       behind that gate, a flip while idle could not be found at once without a
       clock running in idle, which the idle power target forbids.
     - low
     - The compare is between registers and needs no clock, and the lockstep flag
       sits on the ungated clock. A flip of an internal register of a frozen copy is
       found at the next decode or overwritten first, as the specification states.
     - ``top_pair_idle`` flips copy B's output registers, the last compare stage
       and each bit of the lockstep flag while idle (fatal by the third cycle),
       copy B's received word (overwritten by the next reconstruct, which passes),
       the first compare stage and either copy's transfer count (each caught in the
       next window). ``make py-idle_power`` counts the toggles with both copies
       idle. ``pair_lockstep`` proves that the flag is cleared only by reset.
   * - MK-1
     - The plan put share B of the Keccak state and the cross terms under the
       response wipe, which fires three cycles after the last response lane. That
       lane is the third of the sixth KDF block, so the label, the padding and the
       last permutation still follow it. Zeroing share B there gives a random root
       key and tag key (every reconstruct ``ERR_TAG``, every enroll tag wrong), and
       a wipe through the unit's clear zeroes the keystream generator, which then
       runs the rest of the KDF and the HMAC with no randomness.
     - high
     - The response wipe covers the lane registers of the encoder and the
       enrollment engine, and leaves the state shares, cross terms, key and message
       shares and the generator alone. The KDF's end zeroes both state shares and
       the cross terms, where the state is reset for the HMAC.
     - ``top_wipe`` checks the lane registers within the wipe bound.
       ``top_reconstruct`` and ``top_wipe`` check both state shares and both cross
       terms at the end of every KDF. ``top_agree``, ``top_ro_agree`` and
       ``top_enroll`` keep the model's keys, tags and records.
   * - MK-2
     - With a generator that stepped a fixed number of times per permutation,
       every lane of a block, absorbed while no permutation runs, would take the
       same refresh word u. It then cancels out of the lane register's transitions
       and brings back the leak the refresh was added for.
     - medium
     - The generator steps in every cycle in which the Keccak unit is busy, and a
       lane register loads only in such a cycle, so each lane and each chi step
       takes bits of its own step. No random bit serves two lanes or two chi steps.
     - ``encoder_leak`` fails on the deliberate test bug M70 (one refresh word kept
       for a whole rate block) by its check of every lane's refresh word, because at
       RM(1,6) its statistic cannot see a reused word. The lane load assertions of
       the encoder, enrollment engine and vault and the generator's step assertions
       run in every test.
   * - MK-3
     - Without the refresh, every bit of r XOR RM(c_m) is balanced and RM(1,7)
       holds the all-one word, so a lane register's mean toggle count is 32 for
       every r. A first-order test cannot fail on a missing refresh, the refresh
       lies outside the Keccak unit's testbench, and no functional test sees it,
       because u cancels.
     - medium
     - A second-order test applies Welch's t to the centred square of each lane
       register's toggle count, fixed against random response, in the encoder's
       unit test, and fixed against random parent key in a derive test.
     - ``encoder_leak`` fails on the deliberate test bug M69 (refresh removed) by
       its check of every lane's refresh word, because at RM(1,6) a lane without it
       has the same toggle statistics for every response. ``top_derive_leak`` runs
       the same statistic on the vault's lane registers and fails on M85 (plain
       parent key in lane A). A copy without the vault's refresh word passes it and
       fails ``top_derive_refresh`` (M86), whose 21 derives from one stored parent
       must never repeat a key share word at its lane.
   * - MK-4
     - With one toggle total per cycle, about 1,600 flip-flops toggle at random in
       a chi cycle, so one chi random bit tied to zero shifts the mean by about 0.5
       and passes. Read per flip-flop at 4.5, a KDF and an HMAC make millions of
       tests and about 16 false failures in a correct design.
     - medium
     - Welch's t per flip-flop bit and per cycle, with a Bonferroni threshold for
       a family-wise false-failure rate of 10^-3 (6.28 for the 3,048,576 tests of
       the run).
     - ``keccak_leak`` in CI (1,000 runs per group) and ``make keccak-leak``
       (10,000). Both fail on the deliberate test bugs M67 (one chi random bit tied
       to zero) and M68 (a key share register loaded with both shares).
   * - MK-5
     - In an enroll the enrollment engine fed plain r as lane A with lane B zero,
       so the first KDF block held r unmasked in the lane register and the first
       linear step.
     - low
     - The enrollment engine splits r at its lane output into r XOR u and u.
     - ``enroll`` and ``enroll_ro`` check that the two lane shares give the model's
       response, with share B the driven refresh word. ``top_enroll`` and
       ``top_agree`` keep the model's records and tags. ``keccak_leak`` covers the
       state from absorption on.
   * - GC-1
     - Each feed transfer carries its block number, and each decoder copy compares
       it with its own count of accepted transfers, which only a clear or reset sets
       to zero. The level-1 pass leaves the count at 47, so the first transfer of
       the level-2 pass (block 0) would differ in both copies, and every reconstruct
       would end with ``ERR_FAULT`` and a fatal alert. A clear between the passes
       would not help, because it also wipes the level-1 word that the second pass
       needs.
     - high
     - The feed index is 47 x pass + block (0 to 93, seven bits), and the count of
       accepted transfers runs on across the pass boundary.
     - Every reconstruct test, each of which would otherwise end with a lockstep
       error. ``top_pair_fault`` repeats and skips transfers across the pass
       boundary (the first level-2 block repeated and skipped after transfer 47,
       the last level-1 block skipped after transfer 46), and each run posts
       ``ERR_FAULT`` with the ``lockstep`` cause. ``encoder`` checks the indices 0
       to 93 of both passes against the model.
   * - GC-2
     - The 145 rows of header, tag and blocks are 290 words, and no sum of INCR16
       and INCR8 bursts gives 290. The burst pattern of the helper would move 296
       words, so an enroll would write 6 words past the record in NVM, and a
       reconstruct would write 3 rows past it into the share rows of the work RAM
       before the window.
     - medium
     - The record is padded to 148 rows (296 words, 18 INCR16 bursts and one INCR8)
       with three zero rows, which the digest and the tag cover. The header gives a
       length of 296 words.
     - Every top-level enroll, ``top_enroll`` among them, checks each NVM write
       address against the record's extent. Every reconstruct compares work RAM rows 0 to
       147 with the record in NVM at the GMD start and checks that no row above the
       share rows was written. ``helper`` checks the 19 bursts in order, the
       ``ahb_mgr`` proof shows that every NVM address phase lies in the 296-word
       record, and the ``helper_hwdata`` proof that every work RAM row the helper
       reads or writes lies in rows 0 to 147. ``top_flip`` flips a pad bit and
       expects ``ERR_TAG``.
   * - GC-3
     - At a mean p_b of 0.22 a level-1 failure needs five wrong indices among 47
       blocks, and a level-2 failure is rarer still. The 500-response agreement run
       therefore holds almost no failure, and it cannot show that the model and the
       RTL agree on which responses fail, at which level, or on ``ERR_DECODE``.
     - medium
     - The 500-response run stays. A second agreement set places errors on purpose
       in the SRAM and RO models, so that decodes fail at level 1 and at level 2
       and end with ``ERR_DECODE``, and the model predicts the status, the failing
       level and the pass flag of every trial bit for bit.
     - ``top_gc_agree`` beside ``top_agree``. On the release 2.0 RTL its 25
       reconstructs agreed with the model: 18 passed, 3 decoded a wrong level-1
       word and ended with ``ERR_TAG``, and 4 failed level 2 with ``ERR_DECODE``
       (``make run-top_gc_agree``).
   * - AK-1
     - The planned checks (result on the curve, Z not zero, s computed twice from the
       same k and d) pass every fault that leaves a valid point or a consistent
       signature. A stuck top byte of k at the share join or in its work RAM row
       biases every nonce, and about 50 signatures give d by a lattice attack. A stuck
       bit of d enters both s computations alike, and whether the signature verifies
       tells its value. With a failed entropy source the hedged nonce is
       deterministic, and a flipped swap in one ladder step of a message signed twice
       gives d = e(s - s') / (s' r - s r'). ATTEST_KEY can publish a wrong Q on the
       curve the same way.
     - high
     - d and k are each derived twice, into separate rows, and each pair is compared
       in all bits. The second copies feed the second s and the executed scalar
       check. The swap masks, taken where the ALU's select uses them, are shifted into
       an executed-scalar register that must equal k_2 + m n (or d_2 + m n). The
       ladder invariant R1 = R0 + G is checked in projective form, and the base point
       is checked on the curve before the ladder. Every compare is a two-bit code
       behind the flop wrapper.
     - ``pka`` deposits in one copy of d and of k. ``make pka-full`` adds deposits
       in the swap mask, a scalar bit, a work RAM row and the ALU operands in
       mid-ladder, the base point, s_1, Z and R0 at infinity, in both commands, each
       failing exactly the checks the fault model predicts.
       ``top_attest_fault`` and ``top_attest_fault_alu``: deposits in the ladder's
       work RAM rows and ALU registers at the top level end with ``ERR_FAULT``, the
       fatal alert and ``ATTEST_OUT`` zero.
   * - AK-2
     - The planned s = (beta k)^-1 (beta (e + r d)) forms r d before beta enters,
       with r known and different in every signature, which is the classic
       correlation target of ECDSA. Every command also reduces the same 384-bit c_d
       in plain, so any number of identical traces can be averaged.
     - medium
     - The mod-n arithmetic is ordered (beta r) d + beta e, so d only meets fresh
       random factors. The reduction runs on c_d + rho (n - 1) with a fresh 64-bit
       rho. d is listed among the unmasked points with its reason.
     - ``make pka-full``: signatures and keys with chosen beta_1, beta_2, rho, m and
       lambda at their edges equal to the model. The model's tests show that the
       blinded and plain reductions give the same d, and the program generator's
       interpreter (``make py-pka_program``) runs the program in the blinded order
       against the model. The order is in the generated program table.
   * - AK-3
     - ATTEST_OUT was to be staged from work RAM rows while d, k, k', c_d and c_k
       were still in the RAM, with the wipe after the post. One upset of a row
       address in the staging read copies 64 bits of d, or of k (which gives d with
       r and s), into a readable register, and the key cone proof exempted
       ATTEST_OUT entirely.
     - medium
     - Every secret row is zeroed by the engine's program before its output register
       is loaded, the output register is then checked from its own contents, every
       work RAM row is wiped before the post, and ATTEST_OUT is loaded only from the
       engine's output register in the posting cycle of an ``OK``. The key cone check
       shows that ATTEST_OUT's input cone is that register alone.
     - ``key_cone`` (``make formal``). ``make pka-full``: the load address of the
       output register redirected to a row of d in both commands, which fails the
       output check and brings only a zeroed row into the register. The generator's
       interpreter fails a program that leaves a secret element non-zero at the
       output load.
   * - AK-4
     - After LOCK any software can sign any digest with a key that does not depend on
       the firmware. Modified firmware hashes a challenge with the genuine
       firmware's measurements and pushes ATTEST_SIGN, and the verifier accepts it as
       the genuine firmware.
     - medium
     - A 256-bit measurement register M, extended by MEASURE (M = SHA3-256(M ||
       label)), frozen by LOCK, cleared by reset only and readable. ATTEST_SIGN signs
       the message M || D with ECDSA and SHA3-256.
     - ``top_measure``: MEASURE bit for bit, refused after LOCK, kept over a zeroize
       and zero after a reset. ``top_attest_sign`` and ``make attest-long``:
       signatures over M || D equal to the model, whose tests verify every signature
       with the ``cryptography`` package.
   * - AK-5
     - The generator is cleared after every derive, and the keystream check treats a
       busy Keccak cycle with an unseeded generator as a fatal fault. ATTEST_SIGN's
       second derive would then start unseeded, so every ATTEST_SIGN after a
       reconstruct would raise the fatal alert and zeroize the block.
     - medium
     - The generator is seeded once per command, before its first Keccak operation,
       and every Keccak operation of the command runs in that one seeded session with
       no unit clear between them. The generator is cleared after the last.
     - Every top-level ATTEST_SIGN test, with every assertion on, the keystream
       check included. The attest tests withhold acknowledges in the seed draw and
       in the engine's draw. ``keccak``: two attest-like sessions on one seed with
       no clear between them.
   * - R-7
     - Two engines request back to back, each low only in the cycle after its
       acknowledge and never both low in one cycle. The dispatcher left its zeroize
       drain only with the vault idle, and the vault's busy flag included its
       sideload ports, so a zeroize never ended while the traffic lasted and every
       command push was refused, the derive the engines waited for included.
     - high
     - The dispatcher waits for the vault's control state alone. The sideload ports
       keep the vault's clock running, and their requests during a zeroize still get
       error acknowledges.
     - ``top_zeroize_sideload``: traffic on ports 1 and 3 and on all four ports
       through a zeroize, which must end in cycle 260 with a push accepted under
       the traffic. ``vault_zeroize`` proves that a request in flight at the end of
       a zeroize gets an error acknowledge without a key.
   * - R-8
     - The block is idle after an off-time, and the PUF sequencer's clock is
       stopped. The power acknowledge rises on its own and falls, and a reconstruct
       follows at once. The acknowledge synchronizer and the off-time count ran on
       the stopped clock, saw neither edge, and the request rose about 130 cycles
       after the fall instead of ``PWR_OFF``. The same held for an acknowledge that
       came after a rising timeout's off-time, and for the RO switch.
     - high
     - Both acknowledges are synchronized on the ungated clock, and the synchronized
       acknowledge wakes the sequencer's clock until the off count is done. The
       off-time assertion counts on the ungated clock.
     - ``top_ack_glitch`` and ``top_ack_late`` for the SRAM and the RO switch with
       ``i_cg_test_en`` low, the testbench's off-time assertions at the ports in
       every top-level test, and ``puf_off_time`` with the handshake behind a clock
       gate.
