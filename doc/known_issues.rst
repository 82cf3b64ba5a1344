Known issues
============

This list holds the features not built yet, the checks not run yet, and the
weaknesses found by tests, probes and review. Each line gives its reason.

Not built or not run yet
------------------------

* Gate-level simulation runs without timing annotation. Only ``top_reconstruct``
  and the reset test run on the netlists (``make gate``, ``make gate-routed``),
  because the fault test reaches names that a netlist does not keep.
* CI time depends on the machine and its load more than on the release. A whole
  ``.ci/run`` on a clean clone of the release 2.1.1 tree with an empty HOME took 19 min
  48 s on the 8-core build machine, with the end of a sign-off run beside its first
  two minutes: about 11.5 min in ``make test``, 2 min in ``make formal`` and 6 min in
  ``make mutants``. Release 2.1 took 19 min 37 s and release 2.0 28 min 59 s on the
  same machine under other loads. It was not measured on a machine idle from the
  start.
* ``make keccak-leak`` with 10,000 runs a group was last run on release 1.4. Release
  2.1 gave the Keccak unit two output modes, its output port and the vault's root
  stream, and the leakage tests (``keccak_leak`` in CI with 1,000 runs a group, and
  ``make keccak-leak``) still measure only the KDF and HMAC modes, so the new modes,
  the output port and the root stream are not leakage-tested. ``make ro-agree`` and
  ``make pair-campaign`` ran on release 2.0 (see the verification guide) and were
  not repeated on release 2.1, whose decoder and RO front end differ from release 2.0
  only in their reset copy.
* The kit's KLayout DRC deck has not been run in full on the merged layout (only its
  front-end tables, on an earlier layout), and its LVS not at all. DRC rests on the
  router's own check (``make pnr``).
* The attest tests cannot run on a netlist, because their deposits and peeks reach
  engine names that a netlist does not keep, so ``make gate`` runs no attest
  command.

Limits of the design
--------------------

* Level 1 carries the reliability risk of the two-level code, and the P_err figure
  at a mean p_b of 0.15 rests on a bound that is close to its true rate. The longer
  run of ``make py-reliability`` sees 11 wrong indices in 200,000 blocks
  (5.5 x 10^-5 per block), only about a factor of 3 below the bound of 3/20,000
  that a run of 20,000 blocks gives, and the smallest margin of the 20,000-block
  run is 2 of a full scale of 448. At 0.22 one block in 60 has a wrong index.
  Level 2 saw no error in either run (see Level error rates in the reliability
  analysis).
* A level-1 word beyond the code's reach ends with ``ERR_TAG``, never with
  ``ERR_DECODE``. Level-1 trial 4 erases eight blocks, as many as RS(47,39) has
  parity symbols, so its candidate is always a codeword, and the wrong level-1 word
  is found only by the tag. ``ERR_DECODE`` comes from level 2 alone.
* An RO array at the stressed noise (lambda = 0.8273) is not decoded reliably
  with the reset register values. Their thresholds put most bits in class 3, so
  level 1 works nearly on hard decisions, about one block in 50 has a wrong index
  and one of 426 model words decodes wrong (``make py-reliability``). Thresholds
  derived for that noise restore the soft information, but every enroll then has
  more class-0 bits than the reset ``RO_CTRL.class0_max`` of 300 and fails with
  ``ERR_HEALTH``. Such an array needs its own thresholds and a larger class-0
  limit (see Ring-oscillator array in the reliability analysis).
* The share mask generator is a xoroshiro64 state with a byte-wise sum as output.
  It is cheap and gives uniform masks, but it is not a cryptographic generator, so
  a probing attacker who sees several masks may predict later ones.
* The masking is first order in a model of register toggles. Each flip-flop's
  toggle in each cycle is tested on its own, and only the lane registers are also
  tested at second order. Glitches in the combinational logic, coupling between
  wires, and combinations of several registers or cycles are not covered. The chi
  logic combines both shares of a row in one cone of gates before the cross terms
  are registered, so a glitch there can combine them.
* The secret is unmasked at the points the specification lists under Masking: the
  PUF raw capture and write data registers, the RO front end's counts and sums, the
  enroll one-counts, the enrollment engine's response register, the encoder's
  codeword during an enroll and the RO enroll's response in the work RAM, the record
  digest and tag, and the sideload acknowledge key register. The gating of the tag
  shares and of the acknowledge key shares before their XOR rests on keep attributes
  on the gated nets. ``make share-check`` proves on the synthesized, layout and
  routed netlists that every gated net is zero while its gate is off and that each
  register input is formed from the XOR of its own two gated nets (see the synthesis
  guide). It does not show that each gated net's cone holds registers of its own
  share only, and it models no glitches or coupling. The tag register holds the plain tag, so the
  first-order leakage test leaves it out by name.
* The keystream generator is Trivium with an 80-bit key and a 77-bit seeded part of
  its initialization vector, drawn from the entropy port at the start of every
  command. Its state is not masked, so an attacker who reads it can predict every
  later mask of that command. 48 bits of each 512-bit step are not used. The
  generator is checked against the project's own Python Trivium model only, not
  against published test vectors, so a bit-order difference from the standard
  cipher would not be seen.
* The chi proof covers the combinational chi module for every input and random bit.
  The one-cycle pipelining of the cross terms in the Keccak unit is checked by
  assertions in simulation only.
* ``top_derive_leak`` fails on a copy whose vault lane A holds the plain parent key
  (mutant row M85), but not on a copy without the vault's lane refresh. That copy
  was run once outside the mutant table and passed with a largest \|t\| of 1.48.
  Each run of the test loads its parent key freshly from the Keccak unit, whose
  output shares are new every time, so a missing vault refresh does not show in
  it. The refresh is meant for repeated derives from one stored share pair, which
  the test does not model. ``top_derive_refresh`` covers that case and fails on the
  copy (mutant row M86), but it only checks that the parent key share words change
  from one derive to the next, not that they are random.
* Every level-1 block waits 20 cycles in the RM decoder's feed buffer so that the
  decoder's latency is fixed (48 cycles from acceptance to result). Throughput is
  unchanged.
* Each PUF word is held unmasked in the raw capture register and in the write data
  register that drives ``o_puf_wdata``. Both are zero around the cycle that holds
  the word, so their transitions (2 x (32 - HW(w)) toggles of the write data per
  word) expose the Hamming weight of every word to a power or probing attacker. The
  health test's count of ones exposes the same weight, so masking the write port
  alone would remove no leak, and neither point is masked.
* The ``PWR_OFF`` reset value of 256 cycles assumes that the PUF SRAM loses a written
  value within 200 cycles of its acknowledge falling. Nothing in the block checks
  that assumption. A macro that retains its contents longer needs software to raise
  ``PWR_OFF`` after every reset, and a readout that starts before that write is not
  covered.
* The RO front end holds the counts of a pair, their difference, the sums S, the
  word being built and the finished word unmasked, beside the raw capture register.
  Each is zero outside a readout, but its transitions expose the counts and the
  response bits of an RO readout to a power or probing attacker. Only the class
  bits are public.
* An RO enroll holds r unmasked in the offset rows of the work RAM from its readout
  until the majority pass, as the SRAM enroll holds its one-counts. A failed or
  aborted RO enroll relies on the full work RAM wipe after its result or the
  zeroize.
* The RO class thresholds and the count window rest on the specification's
  assumption about the array: frequencies in MHz against the 80 MHz clock, a mean
  near 200 MHz and the noise and process variation of Section 3.2 of "Channel
  Coding for Hardware-Intrinsic Security". An array that departs from it needs new
  register values, and nothing in the block measures the array to check them.
* A reconstruct uses the enrolled classes only, and not the soft value of its own
  measurement (the count difference), because the AWGN sketch that would use it is
  not in the part of the reference document that the design follows.
* The class thresholds are derived from the noise alone and ignore the counters'
  quantization. At the shortest gate the model's mean bit error at lambda = 0.0378
  is 0.021, against 0.012 from the formula (``make py-reliability``). The
  reliability target is still met with a wide margin.
* The decoder pair compares the two copies of the decoder only. A fault before the
  feed splits (the share rows, the record rows, the encoder's masked word, the RM
  feed registers) or after copy A's output (the re-encode, the lanes to the Keccak
  unit) gives both copies the same wrong input or changes nothing they compare. Such
  a fault ends in ``ERR_TAG`` at the latest, because the tag check rejects the
  wrong response, and it can be repeated.
* Both copies run from the same gated clocks, reset and clear. A fault that acts on
  both copies alike, for example a clear or reset pulse, or a clock gate that stops
  both sides for the same cycles, is not a difference between them. The two-cycle
  delay only separates a single glitch in time. The window check catches a stage
  that a stopped clock makes late.
* The lockstep error reveals one bit, whether a fault was detected, as every
  detecting countermeasure does. The cycle at which it is raised depends only on
  what the decoder sees, the response masked by a fresh random codeword.
* While the decoder is idle, a flip of one of copy A's output registers, of the
  first compare stage or of any other register of a copy is not compared until the
  decoder's clock next runs. The next decode either overwrites it or is caught by
  it, and a clear overwrites it, as the specification states.
* The window count sits in the flop wrapper, but an upset of it still moves the
  window's end, between 1,420 and 5,516 cycles as the specification states, always
  with ``ERR_FAULT``. The length is constant only for faults outside the count.
* The two tag compares are kept apart by keep attributes on their accumulators and
  nets only. No check shows that synthesis shares no gate between the two cones, so
  one upset in a shared gate could change both compares alike.
* The stage end counts of the window are constants taken from the working units.
  A change of the tag check, the Keccak unit or the rebuild that changes a stage's
  length makes every reconstruct end with ``ERR_FAULT``. The ``regs`` unit test
  takes its delays from the same constants, so only the top-level tests catch it.
* The block has less than a tenth of the period (1.25 ns) of setup slack before
  layout, the margin aimed at once the reset was registered: 1.148 ns by the ideal
  clock and 1.15 ns by the layout estimate in ``make synth``, which keeps every large
  unit and the public-key engine whole, and 0.924 ns and 0.92 ns with the keep list of
  release 1.4 (``make synth SYN_UNITS=...``, with the Keccak unit and the keystream
  generator kept). The worst path of ``make synth`` runs from the dispatcher's state
  register through its one-hot check, which synthesis builds as a borrow chain over
  the 44 state bits, into the alert and power controller. With the release 1.4 keep
  list the RO front end's class count comes first, and the dispatcher's path follows
  with 1.377 ns. On the RTL before the engine was kept whole ``make synth`` had 1.424
  ns and 1.45 ns. The RTL attempts at the figure were the registered reset, the
  register for each sideload port's slot, the per-register write merge and the
  registered APB address decode, which took the reset and APB ports out of the worst
  paths (the synthesis guide gives the figures of each). A tree or a register in front
  of the dispatcher's one-hot check is the next change, not made in this release.
  Layout meets timing with 0.819 ns of setup slack at the slow corner (``make pnr``).
* The setup figures of a kept unit move with changes elsewhere in the block. The
  public-key engine of release 2.1, unchanged, went from 0.705 ns to -0.095 ns by the
  ideal clock in ``make synth`` when only the dispatcher, the vault and the PUF
  sequencer changed, and its adders were rebuilt to regain the margin (the synthesis
  guide gives the runs). A change in any unit can therefore cost a path elsewhere up
  to about 0.8 ns before layout, so ``make synth`` must be run on every revision that
  is laid out.
* The keystream check cannot hold back the end of a derive. The slot is written and
  the result posted in the Keccak unit's last busy cycle and the cycle after it, so
  a fault first seen in those cycles lets the derive complete, and a sideload
  acknowledge in the post cycle can carry the new key before the zeroize clears the
  slot. Neither cycle uses a generator bit, so that key was computed under checked
  masks. ``top_keystream_end`` runs both cases.
* The keystream check sees a generator that is unseeded or gives an all-zero step. A
  generator stuck in another fixed or short cycle, or one seeded from a constant
  entropy source, gives masks that pass the check.
* The vault's derive check is decided from the vault's registers in the cycle it is
  read and is not a status register, so its codes (``OK``, ``ERR_SLOT_LOCKED``,
  ``ERR_PARENT``, ``ERR_NO_ROOT``) are not spaced apart like the unit status codes.
* The RO pair sums are a shift register, so all 32 sums move on every count
  difference of an enroll. The transitions of the sum registers expose the
  differences between the sums of neighbouring pairs to a power or probing attacker,
  beside the counts and sums that the front end already holds unmasked.

* The engine's checks compare two copies or an invariant, so a fault that acts on
  both copies alike is not seen: a fault in the root key lanes, the key label, the
  nonce label or the engine's constant table (p, n, b, G) before both derives or
  both computations, or a fault in e, which is hashed once. Such a fault gives a
  wrong key or a signature that does not verify, which a verifier rejects, and it
  does not reuse a nonce, because the nonce hashes the same e. r is computed once,
  from the ladder's x, and checked against its own row only. The executed scalar
  takes the swap mask once per ladder step, at the step's last select, so a mask
  flip between that select and the record is caught by the curve and ladder checks
  alone. A consistent fault of that kind in one ladder step of a message signed
  twice while the entropy source has failed (the nonce then deterministic) is the
  case the checks leave to the curve and ladder invariants.
* The engine holds d, k, k', c_d, c_k, the blinding values and the point coordinates
  unmasked in its registers and in the work RAM, and the shares of c_d, c_k, e and
  the next M meet at the engine's input, as the specification's list of unmasked
  points says. Its protection is the fixed sequence, scalar blinding, randomized
  projective coordinates, the blinded reduction of c_d and the blinded mod-n
  arithmetic. No leakage test covers the engine.
* The hedged nonce is deterministic when the entropy source fails, as the
  specification states. It is still secret and different for every message.
* ``ERR_RETRY`` (r or s zero) has a probability of about 2^-256, so only the engine's
  unit test reaches it, with chosen d, k and e and, for r = 0, a deposit.
* In the first cycle of a zeroize the engine can still raise one work RAM or entropy
  request, because the clear was taken off those ports for timing. The engine's
  registers are clear from the second cycle (the ``pka_zeroize`` proof), the request
  is dropped with them, and the work RAM wipe follows.
* The APB address decode registers of the register front end have no reset. They
  load in every cycle, because a setup phase can fall in the last cycle of the
  internal reset, and every access cycle follows a cycle in which they loaded, so no
  result depends on their initial value.
* The attest sequencer has no time-out in the step that waits for the vault's root
  lanes. A Keccak done that came in that step would leave the command waiting until
  a zeroize. The design has no such path, and an assertion checks the step order.
* ``syn/share_check.py`` is 225 lines (172 without blanks and comments), above the
  200 lines aimed at for it.

Limits of the tests
-------------------

* The top-level attest fault tests place several deposits in one run, each run
  failing several checks. That a single deposit gives ``ERR_FAULT`` with exactly its
  own checks failing is shown by the engine's unit test (``make pka-full``), whose
  Keccak unit, vault, entropy source and dispatcher are testbench models. CI's
  ``pka`` runs two of those deposits, and the rest run in ``make pka-full``.
* A digest whose e is at least n is tested at the top level with M = 0 only
  (``dv/tests/cases/attest_digest.txt``, found by a search of about 2.3 x 10^9
  hashes). The engine's unit test covers e at n, n - 1 and 2^256 - 1 directly.
* The engine's modular operations are tested at their edges through the commands'
  inputs only. No ALU instruction is run alone.
* The engine's constant-time proof (``ct_pka``) and its zeroize proof list the
  engine's control registers by name. A new register fails the proof until it is
  listed, so nothing passes silently, but the list is kept by hand.
* No proof covers the dispatcher's attest sequence: that the MEASURE hash runs only
  in a MEASURE, that ATTEST_OUT is loaded only after the work RAM wipe, and that the
  result comes at the same cycle for every outcome are checked by assertions and
  by the top-level tests in simulation.
* The simulator's step trace check (``a_step_trace``) compares only steps that saw
  the same handshake inputs, which is strong for the program run and weak for the
  draw and hash steps. The ``ct_pka`` proof covers those.

* The formal proofs run every unit on the ungated clock, except the off-time proof,
  which runs the power handshake behind the clock-gate latch model with a free wake.
  The zeroize wiring check shows that the vault's clock enable is high during a
  zeroize and while its sideload ports are busy, but no proof models the other
  units' gates or wake terms.
* Mutant row M129 counts as proved equivalent, but its miter assumes that the Keccak
  unit and the RM decoder are idle wherever the dispatcher reads their busy flags.
  The top level asserts this in every simulation (``a_kc_rm_idle_in_wait``), and no
  proof covers it.
* No proof shows that the AHB manager makes progress under wait states, or that
  rows 0 to 147 of the work RAM hold only the record when a store starts. The
  second rests on the enrollment engine's record-row assertion and on
  ``top_enroll``.
* The key and response cone check is structural and stops at the tag match, the
  GMD failure, the lockstep error, the PUF status and the health alert, which the
  specification makes readable. Timing that reaches the APB outputs through control registers is left
  to the constant-time proofs.
* Nothing but the leakage tests checks how the chi random bits are used. The chi
  proof and ``a_chi_shares`` check that the output shares XOR to the right value,
  which also holds with every random bit tied to zero or one bit fed to two ANDs.
  The first-order leakage test catches a tied bit (mutant row M67).
* The second-order statistic of ``encoder_leak`` cannot see a rebuild lane without
  its refresh word. At RM(1,6) such a lane holds a random RM(1,6) codeword plus the
  response, whose toggle count has the same mean and variance for every response.
  The test checks instead that every lane carries a non-zero refresh word not used
  before in the run, which shows that a word is there and fresh, not that it is
  random.
* Some assertions of the masked path restate the assignment they check and cannot
  fail on their own: ``a_req_in_draw`` in the keystream generator, the random-bit
  part of ``a_rand_in_form`` in the Keccak unit, and the ``ks_step`` term of
  ``a_lane_while_stepping`` in ``igp_top``, which holds whenever the Keccak unit is
  busy. That each lane takes its own refresh word rests on the lane units' own
  assertions, such as the encoder's ``a_lane_load_fresh``, and on the lane leakage
  tests.
* The work RAM mux proof has no cover task, because no grant happens before the
  256-cycle wipe after reset ends.
* ``rtl/igp_sg13g2.f`` is not linted, because the lint tools have no model of the
  library's clock-gate cell. Only synthesis reads it.
* The decoders' schedule assertions are proven at the small sizes only: RM(1,4),
  and RS over GF(2^4) with N = 12, T = 2 and three GMD trials. At full size the
  solver did not finish within five minutes, so they are checked in simulation
  there. The two-copy constant-time property is proven at both sizes.
* The formal reader refuses the sequence operators in the RM decoder's assertion
  block, so the RM proof reads the decoder without its assertions and proves a copy
  of its three schedule assertions written in the harness. The other assertions of
  that block are checked in simulation only.
* Verilator 5.052 never counts a ``case`` arm that ends in ``return``, so the arms
  of the status maps in the dispatcher's step sequencer (``puf_result``,
  ``helper_result`` and ``derive_result``) stay at zero in ``make coverage`` although
  every status they return is posted. They are counted as misses.
* No test reaches the ``default`` arm of the dispatcher's state decoder, which only
  a corrupted state reaches (the fault test corrupts the state copy, not the
  state).
* ``top_zeroize_steps`` times its zeroize points from port events and a reference
  run, so nothing at the ports confirms which internal step each one meets. The
  register unit test, with behavioural units behind the dispatcher, and the
  ``zeroize_cg`` cover points show the steps.
* The vault has no unit test of its own. It runs in the top-level tests
  ``top_policy``, ``top_zeroize``, ``top_mask_zero``, ``top_derive_seed`` and
  ``top_derive_leak``, with its assertions on, and in the ``vault_zeroize`` proof.
* The top-level testbench checks the number of entropy words drawn only for commands
  that end with ``OK`` or ``ERR_LOCKED``.
* The testbench files are not part of ``make lint``. Verilator ``-Wall`` reports width
  and unused-signal warnings on them.
* In Verilator, the fault test's ``$assertoff`` of one dispatcher assertion switches
  off every assertion for about 9 cycles around the injected fault.
* The fault tests hold off the design assertions that their injected fault trips by
  design, from the fault to the reset that follows it (the testbench guide lists
  them): the dispatcher's two unit-status assertions in ``top_status_fault``,
  ``top_status_flip`` and ``regs``, the GMD sequencers' ``a_no_symbol_in_trials``
  for the repeated feed transfer of ``top_pair_fault``, the window end and clear
  checks in ``top_window_count``, five clock, pass pulse, clear and work RAM
  handshake assertions in ``top_window_done``, and four keystream assertions in
  ``top_keystream`` and ``top_keystream_end``. A feed index that ``top_pair_fault``
  moves across the pass boundary or inside level 2 gives the RM decoders a block of
  the wrong level, and that test holds off every assertion of the decoder pair and
  the encoder and those of ``igp_top`` itself, because the ones it trips are not
  named. Verilator ignores the scope of ``$assertoff``, so there every assertion,
  the testbench's port checks included, is off over those cycles. The simulator
  keeps the rest on. The ``pair`` test holds off the pair's own assertions in its
  faulted runs.
* ``top_agree`` programs ``PWR_OFF`` to 16 cycles, below the SRAM model's retention
  of 200 cycles. Its readouts are thousands of cycles apart, so no power-up meets a
  retained array, and the SRAM model would fail the run if one did.
* The idle toggle count relies on a correction of Verilator 5.052's toggle counting
  for signals wider than 64 bits (``dv/idle/toggle_fix.h``), which uses internal
  names of that version. A probe signal in the idle testbench fails the test if the
  correction stops applying.
* The RO agreement run reaches its failed decodes only at the noisy level. No RO
  agreement response fails a health test.
* No received word can make every level-2 trial, trial 0 included, give a codeword
  with a symbol other than 0 or 1. A binary received word has S_2k = S_k^2, which
  forces every error value of a pattern of weight 4 or less to be 0 or 1, so a
  codeword that trial 0 finds is always binary. The directed ``ERR_DECODE`` case of
  ``top_gc_agree`` therefore has trial 0 failing its syndromes and trials 1 to 4
  giving non-binary codewords.
* The upper arm of the gate clamp in the RO front end is never reached, because the
  register file refuses a gate above 12. It is counted as a missed branch.
* The RO front end decides a read from the powered level of the cycle before it, so
  a read can go out in the cycle in which that level falls. The common part lowers
  it only after the last read or with a clear, so no test meets the case, and the
  RO measurement proof assumes the same.
* The RO array model of the top-level testbench approximates the Gaussian noise by
  the sum of twelve uniform draws, which has the right variance but no tails beyond
  six standard deviations. The reliability figure uses exact Gaussians.
* The RO unit tests compute their expected values in the testbench with a simpler
  count model than the shared array model, which only the top-level tests use.
* The SRAM model reads the two parameters of Section 3.1 of "Channel Coding for Hardware-Intrinsic
  Security" as an
  unbiased array (mean zero) with a spread set by the target error rate. Biased
  arrays are not modelled.
* The decoder pair proofs run every side of the pair on one ungated clock, so they
  say nothing about the clock requests keeping copy B running. The ``igp_top``
  assertions on the decoder clocks and the ``pair`` test, which gates both clocks as
  the top level does, check that in simulation. The ``pair`` test also checks that
  each request falls once its side is idle.
* The ``pair`` campaign compares copy A's RM outputs and candidate symbol only at
  the falling edge, after the flip of that edge has been made but before it has
  reached the outputs. A difference in them is seen one cycle after the block takes
  it, so the latency from the first difference can read one cycle short, and a
  change that lasts less than a cycle is not seen at all. Such a run counts as
  detected when the lockstep error comes, with no latency from a difference. Only
  the GMD flags are also compared at the rising edge.
* The idle check of the clock requests runs only in fault-free decodes, and only in
  the idle gaps that the test's decode shape has. The RM side is never idle between
  two feeds, because the RM decoder is still busy when the next feed comes. At the
  top level, ``top_pair_idle``, ``top_reconstruct`` and ``top_window`` check the two
  gate enables only from a decode's result to the next command, stretches of 4 to
  31 cycles except one of 517, so a gate that opens by mistake long after a decode
  would mostly go unseen. The check reads the enables, not the gated clocks, so the
  test enable input and the latch cell are not covered by it.
* The pair's no-fault proof assumes that nothing is fed and no word is started in the
  three cycles after a clear or reset. ``igp_top`` asserts the same rule in
  simulation (``a_pair_idle_after_clear``), but no proof at the top level shows it.
  The two-pair timing proof takes the lockstep lemmas of each pair as assumptions,
  which the lockstep proof proves under the same input rules.
* The ``pair`` test in CI flips every register of the pair but only a small part of
  its flip-flop bits (1,840 of 12,514 in the release 1.3 run of the verification
  guide). ``make pair-campaign`` flips every bit, outside CI. Its
  still-used cycles are an approximation from the fault-free trace: a register that
  changes counts as used from its first change to the last candidate read, which
  includes some dead cycles.
* A flip of copy A's GMD state register to done while the GMD clock is stopped
  between two candidate reads was found by ``make pair-campaign`` to reach the
  compare 7 cycles after the output changed, over the campaign's limit of 4 (the
  copy's one-hot check flags it in the next cycle). The GMD clock is now kept on for
  two cycles after copy A shows done, and ``make run-pair`` deposits the fault in
  every read pause, where every run is detected within 3 cycles. The deposits are
  made only in the read pauses, not in other cycles in which the GMD clock stops.
* Silent runs are judged only on the outputs in the cycles in which the block takes
  them (symbol and margin while valid, failure and pass flags with done, the
  candidate symbol on a read). The same bit flipped in both copies in the same cycle
  changed a copy A output without a lockstep error in 59 of 400 such runs of ``make
  pair-campaign``, because a value held longer than two cycles goes wrong in both
  copies alike. This is reported as a figure, not a target.
* The equivalence check allows merged registers, so it does not show that copy B is
  still present. The synthesis copy check does, and it relies on the decoder modules
  being kept whole.
