Igil-PUF verification
=====================

The block is verified by self-checking simulation of every unit and of the whole
block, by formal proofs at small sizes, by line, branch and cover-point coverage,
and by deliberate one-line test bugs (mutants). Expected values come from the
transaction-level model in ``dv/model`` or from an independent implementation,
never from the design.

Test plan
---------

Cover points
------------

Coverage
--------

Formal proofs
-------------

``make formal`` runs every proof under ``formal/``. Each proof is a folder that
holds one ``.sby`` file named after the folder and its harness files. A structural
check on the whole block holds a Yosys script (``.ys``) named in the same way
instead, and passes when Yosys ends without error. The runner copies ``rtl/``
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
spells it with ``$countones``. Each proven property is also written as a concurrent assertion at the end of its
module and runs in the simulator in the unit and top-level tests.

A ``prove`` task with ``abc pdr`` is unbounded. A ``prove`` task with ``smtbmc``
is a k-induction, and the depth given is k, so it is unbounded as well once it
passes. A ``cover`` task is a bounded search and states its depth. Every harness
resets the design in its first cycle and leaves reset free afterwards unless the
table says otherwise. The run times below are those of one ``make formal`` with
``JOBS=4`` on the 8-core build machine, in which the 15 proof tasks of the information
flow, zeroize and ordering subsection took 64 s together.

Constant time
~~~~~~~~~~~~~

Each constant-time proof places two copies of a unit in one harness. The copies
share the clock, reset, clear, start and valid inputs. Every data input is a
separate free input for each copy: the RM spectrum bits and classes, the
syndromes, erasure positions and erasure count, the received symbols and their
margins, and the read index of the decoded word. The proof shows that every
handshake and timing output is equal in both copies in every cycle after the first
reset. Pass, fail and the trial pass flags are data and are not compared, nor are
the symbols, margins and candidate symbols.

.. list-table::
   :header-rows: 1
   :widths: 11 20 22 19 8 20

   * - Proof
     - Unit and size
     - Outputs compared
     - Engine, mode and bound
     - Run time
     - Leaves out
   * - ``ct_rmdec``
     - ``igp_rm_dec``, RM(1,4), 8 butterflies
     - ``o_busy``, ``o_feed_ready``, ``o_sym_valid``, ``o_fsm_err``
     - ``abc pdr``, prove, unbounded. Cover, smtbmc with Yices, depth 16.
     - 3 s and 7 s
     - ``o_sym``, ``o_margin``, and the decoder's own assertions
   * - ``ct_rsdec``
     - ``igp_rs_dec``, GF(2^4), N = 12, T = 2
     - ``o_busy``, ``o_cand_valid``, ``o_done``, ``o_fsm_err``
     - ``abc pdr``, prove, unbounded. Cover, smtbmc with Yices, depth 36.
     - 21 s and 11 s
     - ``o_pass``, ``o_cand_sym``
   * - ``ct_gmd``
     - ``igp_gmd`` with its RS decoder, GF(2^4), N = 12, T = 2, 3 trials, erasure
       step 2
     - ``o_busy``, ``o_done``, ``o_fsm_err``
     - ``abc pdr``, prove, unbounded. Cover, smtbmc with Yices, depth 115.
     - 51 s and 48 s
     - ``o_fail``, ``o_trial_pass``, ``o_cand_symbol``

The run times are those of ``make formal FORMAL_ONLY=ct_rmdec,ct_rsdec,ct_gmd
JOBS=2``.

Each harness keeps to the unit's input rules, which the unit's own assertions
state. The RS decoder is started only when it is idle or cleared, with at most 2T
erasures, and the GMD sequencer gets at most N symbols in a word. The cover tasks
show that these rules still allow whole decodes with different results in the two
copies. They reach an RM symbol that differs between the copies, an RS pass flag
that differs, a GMD trial that passes in one copy only, and the end of a GMD word.

The RS decoder and GMD sequencer are read with their simulation-only assertion
blocks, so each proof also proves every assertion of both copies. Among them are
the single-copy schedule assertions, which give each timing output from the
control inputs alone. At the small size the RS decoder raises ``o_done`` 31 cycles
after ``i_start`` (``a_done_schedule``) and streams candidates 19 to 30 cycles
after it. The GMD sequencer launches each trial one cycle after the last symbol of
the word or after the previous trial's done, and raises ``o_done`` one cycle after
the last trial's done (``a_launch_schedule``, ``a_done_schedule``). A word
therefore ends 97 cycles after its last symbol. The GMD harness also asserts that
the control registers of the two copies match. These lemmas are proven with the
outputs and let the proof close in under a minute.

The formal reader refuses the sequence operators in the RM decoder's assertion
block, so the RM harness restates the three schedule assertions
(``a_fixed_latency``, ``a_feed_ready_schedule``, ``a_busy_schedule``) for one copy
and proves them. At RM(1,4) a symbol leaves 11 cycles after it is accepted, and the
feed is ready again 4 cycles after it.

The proofs cover the small sizes only. At full size the same schedule assertions
run in the unit tests and the top-level tests. The proofs compare port timing
cycle by cycle and say nothing about power, glitches or the clock gates.

Information flow, zeroize and ordering
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The claim that no key or response bit reaches ``o_prdata`` or ``o_hwdata`` is
proved in three steps. The cone check on the whole block shows that no register
holding a key, response bit, share, codeword, decoder value, entropy word or
Keccak state is in the input cone of the APB outputs, once the four outcomes that
the specification makes readable are cut. It is structural, so it cannot miss a
path, but it says nothing about what the cut outcomes and the control registers
in the cone carry. For the AHB write data the check also cuts the helper's
read-ahead buffer, and the two-copy helper proof covers that buffer. It shows that
the helper's bus outputs depend on work RAM read data only in the cycle after the
helper's own granted read of a record row. The APB proof shows that the registered
read data holds a value only in the ready cycle of an accepted read. The register
front end has no input that carries a key, so a two-copy proof of it would have
nothing to vary, and the cone check takes its place.

Key and response cone (``key_cone``)

.. list-table::
   :widths: 22 78

   * - Unit
     - ``igp_top``, the whole block
   * - Size
     - Full size
   * - Property
     - With the tag match, the GMD failure, the PUF status and the health alert cut
       where their units drive them, none of 41 listed registers is in the input
       cone of ``o_prdata``, ``o_pready``, ``o_pslverr`` or ``o_irq``: root and slot
       keys, Keccak state, key, message and tag registers, the codeword, the encoder
       lanes and feed, the RM decoder feed and FHT buffers, the GMD and RS decoder
       values, the PUF readout and shares with their ones count, the enrollment
       counts and response, the entropy word, the mask generator and the work RAM
       read register. With the helper's read-ahead buffer cut as well, none is in
       the cone of ``o_hwdata``. Each listed register and each cut point must exist,
       so a renamed register fails the check.
   * - Engine
     - Yosys ``select`` on the flattened design
   * - Mode and bound
     - Structural, unbounded
   * - Run time
     - 51 s
   * - Leaves out
     - What the four cut outcomes carry (each is a result code or alert cause of
       the specification), timing that reaches the outputs through control registers
       (the cone holds the control registers of every unit, and the constant-time
       proofs cover the decoders), and the sideload key ports, which carry keys by
       design.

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
     - 3 s and 2 s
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
       equal only in the cycle after a granted read of rows 0 to 267 and free in
       every other cycle. Both then drive the same ``o_hwdata``, ``o_haddr``,
       ``o_htrans``, ``o_hwrite``, ``o_hburst`` and work RAM requests, and every read
       the helper makes is of a row from 0 to 267.
   * - Engine
     - smtbmc with Yices
   * - Mode and bound
     - Prove, k-induction, k = 3. Cover, depth 20, reaches a store beat with
       non-zero data and a fetched row written to the work RAM.
   * - Run time
     - 14 s and 5 s
   * - Leaves out
     - What rows 0 to 267 hold when a store starts. Enrollment builds the record in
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
     - From the second cycle of the zeroize flag until it drops, the root key, its
       pending and valid bits and the eight slot keys, policies and valid bits are
       all zero, under any other inputs. This meets the 64-cycle bound with 63 cycles
       to spare. No sideload port carries a non-zero key while the flag is set, every
       clock enable is high while the flag is set, and the start pulse marks the
       first flag cycle.
   * - Engine
     - ``abc pdr``, and smtbmc with Yices for the cover task
   * - Mode and bound
     - Prove, unbounded. Cover, depth 24, reaches a derive whose key arrives in the
       first flag cycle with a valid root and slot, a root key on the key bus and a
       sideload acknowledge during the flag, and a flag of 8 cycles.
   * - Run time
     - 34 s and 4 s
   * - Leaves out
     - The clock gate (the vault runs on the ungated clock here, and the zeroize
       wiring check covers its enable), a fault that flips vault flops directly,
       and the end of the zeroize (the wipe and dispatcher inputs are free).

Zeroize wiring (``zeroize_wiring``)

.. list-table::
   :widths: 22 78

   * - Unit
     - ``igp_top``, the whole block
   * - Size
     - Full size
   * - Property
     - The vault's zeroize input is the flag register of ``igp_alert_pwr``. The
       vault's flops run on the output of clock gate 8, whose enable is high
       whenever the flag is set. The start pulse of the flag requests the work RAM
       wipe.
   * - Engine
     - Yosys ``sat`` on the logic between registers and latches
   * - Mode and bound
     - Combinational, with every register and latch output free
   * - Run time
     - 12 s
   * - Leaves out
     - The clock-gate latch itself. Its enable is sampled while the clock is low,
       and the flag changes only at a rising edge, so the edge that ends the
       first flag cycle reaches the vault.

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
     - 2 s and 2 s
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
     - Four clients, 512 rows
   * - Property
     - At most one grant per cycle, only to a requester, and the lowest requesting
       client wins. No grant during a wipe, and a grant whenever a client requests
       outside one. A wipe starts in the cycle after its request, writes zeros under
       a full mask to rows 0 to 511 in order, one per cycle, and ends. Only the
       granted client reaches the RAM port, and the port is idle without a grant or
       a wipe.
   * - Engine
     - ``abc pdr``
   * - Mode and bound
     - Prove, unbounded. There is no cover task, because the wipe after reset takes
       512 cycles before any grant.
   * - Run time
     - 14 s
   * - Leaves out
     - The array and its read data (``wram_macro`` and the top-level wipe checks).

AHB-Lite manager (``ahb_mgr``)

.. list-table::
   :widths: 22 78

   * - Unit
     - ``igp_ahb_mgr``
   * - Size
     - Full record, 33 INCR16 bursts and one INCR8
   * - Property
     - A data phase runs only behind an accepted address, until ``i_hready``.
       ``o_htrans``, ``o_haddr``, ``o_hburst`` and ``o_hwrite`` hold while
       ``i_hready`` is low, except for the IDLE of an ERROR response. Each burst opens
       with NONSEQ at ``NVM_BASE`` plus 64 bytes per completed burst, in order, with
       its own burst type, and each SEQ beat steps by one word within the burst
       length. BUSY never appears. A burst is restarted at most ``BUS_RETRY.limit``
       times, a transfer fails only after one more ERROR, and a transfer that ends
       without error moved all 34 bursts. Write data is non-zero only in the data
       phase of a write, and is zero for every beat accepted after a clear.
   * - Engine
     - smtbmc with Yices
   * - Mode and bound
     - Prove, k-induction, k = 4. Cover, depth 40, reaches a restart after two
       ERRORs, a failed transfer, the second burst and a drained write.
   * - Run time
     - 2 s and 3 s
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

Mutants
-------
