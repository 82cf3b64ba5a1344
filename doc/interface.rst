Igil-PUF interface specification
================================

Igil-PUF turns the power-up state of a 3,008-bit PUF SRAM into a 256-bit root key
and keeps the keys derived from it in a vault. Software controls the block through
APB registers and never reads a key. An enroll command reads the SRAM 16 times and
writes a helper record to external NVM. A reconstruct command reads the SRAM once,
fetches the record, decodes it in a fixed number of cycles, checks the record's tag
and only then loads the root key. Derive commands fill eight key slots, and crypto
engines fetch exportable slot keys over four sideload ports. The block also
signs attestation statements with an ECDSA P-256 key derived from the root key,
over a measurement register that boot code extends.

This document is the reference for the RTL, the transaction-level model and the
tests. Every convention that the model shares with the RTL is stated here once.

Clock and reset
---------------

The block has one clock (``i_clk``, 80 MHz) and one synchronous active-low reset
(``i_rst_n``). There is one clock domain, so a reset always resets the whole block.

The block registers ``i_rst_n`` once before it uses it. This internal reset is the
value that ``i_rst_n`` had at the previous rising edge, and it resets every unit and
holds the port outputs quiet. Every unit therefore enters and leaves reset one cycle
after the port. In the table, edge R is the first rising edge at which ``i_rst_n`` is
low and edge F is the first one after it at which ``i_rst_n`` is high again, so F is
R + 1 for a reset of one cycle.

.. list-table::
   :header-rows: 1

   * - Rising edge
     - Units
     - Ports in the cycle after the edge
   * - R
     - take an ordinary step
     - quiet
   * - R + 1 to F
     - are reset
     - quiet
   * - F + 1
     - take their first step after reset
     - as the units drive them

The cycle that ends at edge R, the first one with ``i_rst_n`` low, is an ordinary
cycle. The outputs behave as outside reset, and an APB access whose ready cycle it is
completes with its usual response. The reset then clears whatever that access wrote.

From edge R until edge F + 1, that is, in the cycle after each edge from R to F:

* ``o_pready`` and ``o_pslverr`` are low and ``o_prdata`` is zero.
* ``o_htrans`` is IDLE, ``o_puf_pwr_req``, ``o_puf_cs``, ``o_puf_we``,
  ``o_ro_pwr_req``, ``o_ro_run``, ``o_ro_cs`` and ``o_ent_req`` are low, and
  ``o_puf_wdata``, ``o_ro_group`` and ``o_ro_pair`` are zero.
* ``o_sl_ack`` and ``o_sl_err`` are low and ``o_sl_key`` is zero on every port.
* ``o_irq``, ``o_alert_fatal`` and ``o_alert_recov`` are low.

The register front end registers an access at edge F + 1 at the earliest. An access
whose setup phase is the cycle that ends at edge F, or a later one, takes the usual
three cycles. An access whose access phase starts earlier, during reset or in the
cycle that ends at edge F, is registered at edge F + 1 and completes in the cycle after
it. If you start the setup phase in the last cycle with ``i_rst_n`` low, the access
therefore takes one cycle more than usual. No input port reaches an output port
through logic alone, ``i_rst_n`` included.

Reset clears every register, the command and result queues, the vault and the
lock. The work RAM keeps its contents through reset, so after every reset the block
first overwrites all 256 rows of the work RAM with zeros (the wipe, about 260
cycles, shown as ``STATUS.wipe_busy``). Register accesses and command pushes are
accepted during the wipe. The first queued command starts after it.

A reset in the middle of a command ends it without a result. A reset in the middle
of an AHB burst ends the burst at once, as the AHB-Lite protocol allows for a
manager reset.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_clk``
     - in
     - 1
     - Clock
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous active-low reset
   * - ``i_cg_test_en``
     - in
     - 1
     - Forces every clock gate open (scan and test)
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1
     - APB4 control
   * - ``i_paddr``
     - in
     - 12
     - APB4 byte address, bits 1:0 ignored
   * - ``i_pwdata``
     - in
     - 32
     - APB4 write data
   * - ``i_pstrb``
     - in
     - 4
     - APB4 byte strobes
   * - ``i_pprot``
     - in
     - 3
     - APB4 protection
   * - ``o_prdata``
     - out
     - 32
     - APB4 read data
   * - ``o_pready``, ``o_pslverr``
     - out
     - 1
     - APB4 ready and error
   * - ``o_haddr``
     - out
     - 32
     - AHB-Lite address
   * - ``o_htrans``
     - out
     - 2
     - AHB-Lite transfer type (IDLE, NONSEQ, SEQ; BUSY is never used)
   * - ``o_hwrite``
     - out
     - 1
     - AHB-Lite write
   * - ``o_hsize``
     - out
     - 3
     - Always word (``3'b010``)
   * - ``o_hburst``
     - out
     - 3
     - INCR16 (``3'b111``) or INCR8 (``3'b101``)
   * - ``o_hprot``
     - out
     - 4
     - Always data, privileged, non-bufferable, non-cacheable (``4'b0011``)
   * - ``o_hmastlock``
     - out
     - 1
     - Always low
   * - ``o_hwdata``
     - out
     - 32
     - AHB-Lite write data
   * - ``i_hrdata``
     - in
     - 32
     - AHB-Lite read data
   * - ``i_hready``, ``i_hresp``
     - in
     - 1
     - AHB-Lite ready and response
   * - ``o_puf_cs``
     - out
     - 1
     - PUF SRAM access enable, read or write
   * - ``o_puf_we``
     - out
     - 1
     - PUF SRAM write enable, high only with ``o_puf_cs``
   * - ``o_puf_addr``
     - out
     - 8
     - PUF SRAM word address (0 to 93)
   * - ``o_puf_wdata``
     - out
     - 32
     - PUF SRAM write data, zero in every cycle without a write
   * - ``i_puf_rdata``
     - in
     - 32
     - PUF SRAM read data, one cycle after a read
   * - ``o_puf_pwr_req``
     - out
     - 1
     - PUF SRAM power-switch request
   * - ``i_puf_pwr_ack``
     - in
     - 1
     - PUF SRAM power-switch acknowledge, asynchronous
   * - ``o_ro_pwr_req``
     - out
     - 1
     - RO array power-switch request
   * - ``i_ro_pwr_ack``
     - in
     - 1
     - RO array power-switch acknowledge, asynchronous
   * - ``o_ro_group``
     - out
     - 8
     - RO group whose oscillators run and are read (0 to 93)
   * - ``o_ro_run``
     - out
     - 1
     - RO gate, the group's counters count while it is high
   * - ``o_ro_cs``
     - out
     - 1
     - RO count read
   * - ``o_ro_pair``
     - out
     - 5
     - RO pair to read (0 to 31)
   * - ``i_ro_rdata``
     - in
     - 32
     - RO counts of the pair read, one cycle after the read, count a in bits 15:0
   * - ``o_ent_req``
     - out
     - 1
     - Entropy request
   * - ``i_ent_ack``
     - in
     - 1
     - Entropy acknowledge, data valid
   * - ``i_ent_data``
     - in
     - 32
     - Entropy word
   * - ``i_sl_req``
     - in
     - 4
     - Sideload request, one bit per port
   * - ``i_sl_slot``
     - in
     - 4 x 3
     - Requested slot, per port
   * - ``o_sl_ack``
     - out
     - 4
     - Sideload acknowledge, one cycle
   * - ``o_sl_err``
     - out
     - 4
     - Error flag, valid with ``o_sl_ack``
   * - ``o_sl_key``
     - out
     - 4 x 256
     - Key, non-zero only in the acknowledge cycle of a served request
   * - ``o_irq``
     - out
     - 1
     - Level interrupt
   * - ``o_alert_fatal``
     - out
     - 1
     - Sticky fatal alert, cleared only by reset
   * - ``o_alert_recov``
     - out
     - 1
     - Recoverable alert, high while any recoverable cause is set

APB4
~~~~

The register port is an APB4 subordinate with one wait state. ``o_pready`` goes
high in the second cycle of the access phase (the cycle after the first cycle in
which ``i_psel`` and ``i_penable`` are both high), so every access takes three
cycles. The block registers the access at the end of the first access-phase cycle.
Read data therefore show the registers as they are in that first cycle, and a
change at the clock edge that starts the ready cycle is seen by the next read.
``o_pslverr`` and every side effect belong to the cycle in which ``o_pready`` is
high. ``o_prdata`` is zero in every cycle other than the second access-phase
cycle of a read without error. ``o_pslverr`` is high for:

* an address outside the register map,
* any access with ``i_pprot[0]`` low (unprivileged). It has no effect and a read
  returns zero,
* a write to ``CMD`` or ``ZEROIZE`` with ``i_pstrb`` other than ``4'hf``,
* a push that is refused (see Commands),
* a write to a configuration register while ``STATUS.busy`` is set,
* a write to ``RO_CTRL`` that would set its gate field, after the byte strobes, to
  a value outside 10 to 12.

A refused access changes no state. Writes to read-only registers are ignored
without an error. Writes to read-write registers honour ``i_pstrb`` per byte.
Write-only registers read as zero, and ``RESULT`` reads as zero when the result
queue is empty.

``o_prdata``, ``o_pready`` and ``o_pslverr`` are driven from registers, and no input
port reaches an output port of the block through logic alone. The reset acts on them
through the internal reset, as Clock and reset describes.

AHB-Lite
~~~~~~~~

The block is the only manager on its AHB-Lite port and accesses the helper record
at ``NVM_BASE``. The 296-word record is moved in 18 INCR16 bursts followed by one
INCR8 burst, in address order, reads for reconstruct and writes for enroll.
``NVM_BASE`` is 64-byte aligned, so no burst crosses a 1 KB boundary. Bursts are
not interleaved with other transfers and BUSY is never issued. ``o_htrans`` goes
back to IDLE between bursts. Record addresses wrap from 0xFFFFFFFF to 0.

An ERROR response follows the two-cycle AHB-Lite rule. In the second cycle of the
response the manager drives IDLE, cancels the rest of the burst and then restarts
the same burst from its first address. Each burst may be restarted
``BUS_RETRY.limit`` times. One more ERROR fails the command with ``ERR_BUS`` and a
recoverable alert.

PUF SRAM and power switch
~~~~~~~~~~~~~~~~~~~~~~~~~

The PUF SRAM is powered only during a readout. Its port makes at most one access
per cycle: a read when ``o_puf_cs`` is high and ``o_puf_we`` is low, a write when
both are high. A write takes effect at the clock edge that ends its cycle. Read
data are on ``i_puf_rdata`` in the cycle after the read. ``o_puf_we`` is high only
together with ``o_puf_cs``, and ``o_puf_wdata`` is zero in every cycle without a
write. All four outputs are driven from registers.

A readout runs as follows:

1. ``o_puf_pwr_req`` rises, once the off-time of the previous power-down has
   passed (see Off-time).
2. ``i_puf_pwr_ack`` rises. It is asynchronous to ``i_clk`` and passes through a
   two-flop synchronizer before any logic uses it.
3. The block waits ``PWR_SETTLE`` cycles after the synchronized acknowledge and
   reads words 0 to 93 in address order. The first read is made ``PWR_SETTLE`` + 4
   cycles after the first cycle in which ``i_puf_pwr_ack`` is high at the port, and
   never later than ``PWR_SETTLE`` + 5 cycles after it. ``i_puf_rdata`` is sampled in
   the cycle after each read. The SRAM holds its power-up state while it is powered, so the
   block may pause between reads.
4. With ``AGE_CTRL.enable`` set, every word is written back with its complement and
   the request is held for the dwell (see Anti-aging writes). With it clear, no
   word is written.
5. ``o_puf_pwr_req`` falls, at the end of the dwell with anti-aging on, and in the
   cycle after the last read data is sampled with anti-aging off.
6. ``i_puf_pwr_ack`` falls. The readout is finished once the synchronized
   acknowledge has been low for ``PWR_OFF`` consecutive cycles.

If the synchronized acknowledge does not rise within ``PWR_TIMEOUT`` cycles of the
request, the request is dropped and the command fails with ``ERR_POWER``. No word is
then read or written. If it does not fall within ``PWR_TIMEOUT`` cycles of the
request falling, the command also fails with ``ERR_POWER``. Before a power-up the
block waits for the off-time, and if the synchronized acknowledge is seen high in
``PWR_TIMEOUT`` cycles of that wait, the command fails with ``ERR_POWER`` without
raising the request. The wait counts the cycles with the acknowledge high, in
all and not necessarily in a row. The wait at the end of a readout (step 6) fails
the same way when the acknowledge rises again on its own. Each of these raises the
recoverable alert. A readout that fails a health test and also times out ends with
``ERR_POWER`` and sets only the power cause.

Anti-aging writes
^^^^^^^^^^^^^^^^^

A cell that holds its power-up value while powered ages toward the opposite value,
so its preference weakens and the response drifts away from the enrolled one over
the life of the part. A cell that holds the complement ages toward its own
preference instead. With ``AGE_CTRL.enable`` set, the block therefore writes the
complement of every word back during the readout and keeps the SRAM powered until
every cell has held its complement at least as long as it held its power-up value.

Word k is written in the cycle after its read data are sampled. In that cycle
``o_puf_cs`` and ``o_puf_we`` are high, ``o_puf_addr`` is k and ``o_puf_wdata`` is
the bitwise complement of the ``i_puf_rdata`` sampled for word k. No read is made in
a write cycle, so reads and writes interleave, and every word is written exactly
once per readout, in address order. The writes run whatever the data and whatever
the health result, so a failing readout takes as long as a passing one.

Let W be the cycle in which word 93 is written and H the number of cycles from the
first cycle in which ``o_puf_pwr_req`` is high up to W, both included. After W the
request stays high for exactly H + ``AGE_CTRL.dwell`` cycles and falls in cycle
W + H + dwell + 1, so it is high for 2H + dwell cycles in all. The supply of the
SRAM rises after the request and every word is written at or before W, so every
cell held its power-up value for at most H cycles and holds its complement for at
least H + dwell cycles.

H is at most ``PWR_TIMEOUT`` + ``PWR_SETTLE`` + 3 + R, where R is the number of
cycles from the first read to the last write. R depends only on how fast the words
are taken up. In an enroll the enrollment engine takes a pair of words in at most
ten cycles, and in a reconstruct the share stores have the work RAM to themselves,
so R is below 1,024 and H below 132,100. H + dwell is therefore below 197,635. The
block keeps H and the dwell in 18-bit counters (up to 262,143), which cannot
overflow for any register values.

A rising-acknowledge timeout writes nothing. A zeroize or a reset drops the request
and ends the writes (see Zeroize for the cycle), and ``o_puf_cs`` and ``o_puf_we``
are low from the first cycle of reset.

A readout word is held unmasked in exactly two registers: the raw capture register,
which feeds the health tests and the share split, and the write data register that
drives ``o_puf_wdata`` with its complement. Each holds its value for one cycle and is
zero otherwise.
Their transitions expose the Hamming weight of every word, as the known issues
describe.

Off-time
^^^^^^^^

With the complement written, an SRAM that is powered up again before it has lost its
contents returns data pulled toward the complement, and the decode fails. After
every fall of ``o_puf_pwr_req``, whatever its cause (the end of a readout, a
falling-acknowledge timeout, a zeroize or a reset), the request rises again only
once the synchronized acknowledge has been low, with the request low, for
``PWR_OFF`` consecutive cycles. The count runs whether or not a command runs, so an
acknowledge that rises while the block is idle restarts it. It is kept through a
zeroize. Reset restarts it, so the first rise after reset waits the same. The count
is compared with the ``PWR_OFF`` value in force when the request is about to rise,
which is the reset value of 256 unless software has written another value since the
reset. The count stops at the ``PWR_OFF`` value in force, so a larger value written
later adds the difference before the next rise. Note that the work RAM wipe after a
reset alone delays the first readout by more than 256 cycles.

The reset value assumes that no cell of the PUF SRAM keeps a written value longer
than 2.5 us (200 cycles) after the acknowledge falls, which a power switch that
clamps the array supply to ground when it is off provides. For a macro that retains
its contents longer, software must write ``PWR_OFF`` with a larger value after every
reset, before it pushes the first command.

Ring-oscillator array
~~~~~~~~~~~~~~~~~~~~~

The block can take its response from a ring-oscillator array instead of the PUF
SRAM. ``RO_CTRL.source`` selects the source of every enroll and reconstruct, and
only the selected source's domain is powered for a command. The array holds 94
groups of 32 oscillator pairs, 6,016 oscillators in all, with a 16-bit counter per
oscillator. Group g gives PUF word g and pair p gives bit p of that word, so the
response, record and key conventions of the SRAM source apply unchanged.

A measurement of group g runs as follows:

1. ``o_ro_group`` is g from the first cycle in which ``o_ro_run`` is high until the
   cycle of the read of pair 31, both included.
2. ``o_ro_run`` is high for exactly G = 2^e consecutive cycles, with e from
   ``RO_CTRL.gate``. The array clears the group's 64 counters at the clock edge that
   first samples ``o_ro_run`` high and counts while it is high.
3. ``o_ro_run`` falls, and stays low for at least the stop time of 8 cycles before
   the first read, so the counters have settled.
4. The pairs are read in pair order, 0 to 31, each exactly once. A read is a cycle
   with ``o_ro_cs`` high and the pair on ``o_ro_pair``. ``i_ro_rdata`` carries the
   pair's two counts in the cycle after the read, count a in bits 15:0 and count b
   in bits 31:16. Reads may be spaced.
5. ``o_ro_run`` rises for the next measurement no earlier than two cycles after the
   read of pair 31.

``o_ro_run`` and ``o_ro_cs`` are never high together, and ``o_ro_cs`` is high only
while the domain is powered. Every output of the port is driven from a register.
All are low or zero in every cycle without a measurement, from the first cycle of
reset, and from cycle 3 of a ZEROIZE write in the same way as the PUF SRAM port.

The array has its own power switch, with the same four-phase handshake as the PUF
SRAM (see PUF SRAM and power switch). ``PWR_TIMEOUT``, ``PWR_SETTLE`` and
``PWR_OFF`` apply to it, each failure gives ``ERR_POWER`` and the recoverable cause
``power``, and its off-time is counted separately from the SRAM's. The first
measurement starts once ``PWR_SETTLE`` cycles have passed after the synchronized
acknowledge, and ``o_ro_pwr_req`` falls in the cycle after the read data of pair 31
of the last measurement are sampled. Anti-aging writes do not apply to the array,
because aging is common to all oscillators and cancels in a comparison (Section 3.2.1
of "Channel Coding for Hardware-Intrinsic Security").

A reconstruct measures groups 0 to 93 once each, in group order. An enroll
measures each group 16 times back to back, group 0 first, so the readout takes
1,504 measurements in one power cycle. Either readout takes about
N x (G + 50) cycles for N measurements (0.39 million cycles for a reconstruct at
the reset value of e). It ends before the record fetch, so the timed window does
not change.

Gate length
^^^^^^^^^^^

``RO_CTRL.gate`` holds e, from 10 to 12, with a reset value of 12 (51.2 us). A
write that would set another value is refused with ``o_pslverr``.

The upper bound keeps every counter below its maximum value. The specification
assumes that no oscillator of the array runs faster than 1,000 MHz, which is 12.5
counts per clock cycle, and 12.5 x 2^12 = 51,200 is below 65,535 while
12.5 x 2^13 is not.

The lower bound keeps quantization ties rare. A reconstruct bit whose two counts
are equal is 0 (Section 3.2.2, eq. 3.18), so ties pull every word toward the lower
limit of the bias test. At the frequency scale below, a pair's count difference
has a spread of about 13.4 counts at e = 10, so about 3% of the bits tie (90 of
3,008). This lowers the mean weight of a reconstruct from 1,504 to about 1,459,
more than six standard deviations above ``HEALTH_HW.min``. At e = 8 the mean
would fall below it. At e = 9 the class 0 boundary below would also fall under one
count, so class 0 would mean a tie.

Frequency scale
^^^^^^^^^^^^^^^

The thresholds and the count window are given in counts per gate cycle, so they
keep their meaning for every gate length. Their reset values rest on the
specification's own assumption about the array, which the testbench model
follows:

* Oscillator frequencies are in MHz against the 80 MHz clock, so a frequency f
  gives f / 80 counts per clock cycle. The device mean is near 200 MHz (2.5 counts
  per cycle).
* The process variation and the measurement noise of every oscillator follow the
  model of Section 3.2 of "Channel Coding for Hardware-Intrinsic Security", with
  sigma_PV = 0.74 MHz and sigma_NOISE = 0.028 MHz, so lambda = 0.0378 (eq. 3.26).

An array whose frequencies or noise differ from these must get thresholds
recomputed by the rules below.

Reconstruct bits
^^^^^^^^^^^^^^^^

In a reconstruct, bit p of word g is 1 when count a of pair p exceeds count b and 0
otherwise, from the single measurement of group g. The word then takes the path of
an SRAM word: health tests on the raw word, share split, and the work RAM share
rows. The classes stored in the record are the only soft information used.

Enroll bits and classes
^^^^^^^^^^^^^^^^^^^^^^^

In an enroll, let D_m = a - b be the signed count difference of pair p in
measurement m of its group, and S = D_1 + ... + D_16. S is kept exactly, in 21 bits
signed.

* Bit p is 1 when S > 0 and 0 when S < 0. When S = 0 it is bit p of the group's
  tie word (see Entropy order).
* The class of bit p is 0 when S = 0. Otherwise it is the number of thresholds
  T1, T2 and T3 (``RO_THRESH_LO`` and ``RO_THRESH_HI``) for which
  \|S\| x 2^16 >= T x 2^e. The comparison is exact.

The thresholds are unsigned numbers with 16 fraction bits, in counts per gate
cycle summed over the 16 measurements. The class of an SRAM bit with a one-count n
stands for a range of bit error probability, with boundaries at d = \|n - 8\| of 1.5,
3.5 and 6.5, that is p_e of 6.5/16, 4.5/16 and 1.5/16. An RO bit has error
probability Phi(-\|f_a - f_b\| / (sqrt(2) sigma_NOISE)) (Section 3.2.2, eq. 3.19, and
Section 3.2.3, eq. 3.23), so boundary p_e lies at

    \|f_a - f_b\| = sqrt(2) x sigma_NOISE x Phi^-1(1 - p_e)

and the threshold is T = round(16 x \|f_a - f_b\| / 80 x 2^16). Each RO class thus
stands for the same range of error probability as the SRAM class of the same
number, and both sources use the same class weights.

.. list-table::
   :header-rows: 1

   * - Boundary
     - p_e
     - Phi^-1(1 - p_e)
     - abs(f_a - f_b), MHz
     - Threshold
   * - Class 0 to 1
     - 0.40625
     - 0.2372
     - 0.00939
     - T1 = 123
   * - Class 1 to 2
     - 0.28125
     - 0.5791
     - 0.02293
     - T2 = 301
   * - Class 2 to 3
     - 0.09375
     - 1.3180
     - 0.05219
     - T3 = 684

A tie always gets class 0 and a random bit, so a public class-0 mark never reveals
its response bit.

For every group the front end hands on the majority word with its 64 class bits,
which take the place of the SRAM one-counts. The enrollment engine writes the word
into its half of its block's offset row and the classes into the word's class row,
both in the record layout. Its final pass reads each block's offset row, adds the
block word RM(a_b, s_b) in place, and sends the response to the KDF. From there the
enroll is that of the SRAM source.

RO health tests
^^^^^^^^^^^^^^^

Every count of every measurement, a and b, must lie in the count window. A count c
fails when c = 65,535, when c x 2^16 < ``RO_WINDOW_MIN`` x 2^e, or when
c x 2^16 > ``RO_WINDOW_MAX`` x 2^e. The window fields use the same fixed point as
the thresholds, per single measurement. Their reset values, 1.0 and 8.0 counts per
cycle (80 MHz and 640 MHz), fail a dead, slow or saturated oscillator.

* A reconstruct fails when a count leaves the window, and the bias and stuck-word
  tests run on its 94 words as for the SRAM.
* An enroll fails when a count leaves the window, when the bias or stuck-word test
  fails on its 94 majority words, or when more than ``RO_CTRL.class0_max`` bits
  have class 0. The word tests do not run on single measurements, because the
  measurements of one group are alike by design.

The readout runs to its end whatever the data, so a failing readout takes as long
as a passing one and an enroll draws all its tie words. A failure then ends the
command with ``ERR_HEALTH`` and the recoverable cause ``health``, and the readout is
wiped. An array whose oscillators all run at one frequency gives words of noise
that pass the bias test, but most bits are class 0 (about 60% at e = 12), so the
class 0 limit fails its enroll.

The counts, their differences, the sums S and the compare results are held
unmasked inside the front end, beside the raw capture register, as the known issues
describe. Each is zero outside a readout and after a clear or the response wipe.

Entropy
~~~~~~~

The entropy port transfers one 32-bit word in every cycle in which ``o_ent_req``
and ``i_ent_ack`` are both high. The source raises ``i_ent_ack`` only while
``o_ent_req`` is high and may take any number of cycles. The block may lower
``o_ent_req`` before an acknowledge (for example on zeroize), and no word is then
transferred. Entropy is never drawn inside the reconstruct window.

Sideload
~~~~~~~~

Each of the four sideload ports serves one crypto engine. An engine raises
``i_sl_req[p]`` with ``i_sl_slot[p]`` and holds both until ``o_sl_ack[p]`` is high
for one cycle. In that cycle ``o_sl_err[p]`` is low and ``o_sl_key[p]`` carries the
slot's key, or ``o_sl_err[p]`` is high and the key is zero. The engine must lower
``i_sl_req[p]`` in the cycle after the acknowledge. A request still high in the
second cycle after the acknowledge is a new request.

A request is granted without error when the slot is valid, exportable and bound to
port ``p``. Any other request (an empty slot, a non-exportable slot, a slot of
another port) gets an error acknowledge and sets the recoverable alert cause
``sideload``.

The vault serves at most one request per cycle. Ports with a pending request are
served in round-robin order, starting with the port after the one served last,
and with port 0 after reset. A lone request that is first sampled high at clock
edge *n* is acknowledged in the cycle after edge *n+1*, and a request waits at most
three other acknowledges. An acknowledge always reflects the slot as it is at the edge
that starts the acknowledge cycle (see Derive).

Interrupt and alerts
~~~~~~~~~~~~~~~~~~~~

``o_irq`` is high while ``INTR_STATE & INTR_ENABLE`` is non-zero.
``o_alert_recov`` is high while any bit of ``ALERT_CAUSE.recov`` is set.
``o_alert_fatal`` rises when a fatal cause is detected and stays high until reset.

Register map
------------

Every register is 32 bits wide. Unlisted bits read as zero. The C header
``sw/igp_regs.h`` carries the same map and a test keeps the two equal.

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 14 52

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x000
     - ``ID``
     - RO
     - 0x49475001
     - Block identifier
   * - 0x004
     - ``STATUS``
     - RO
     - 0x00000400
     - [0] busy, [3:1] cmd_count, [6:4] res_count, [7] root_valid, [8] locked,
       [9] zeroize_busy, [10] wipe_busy, [11] fatal
   * - 0x008
     - ``INTR_STATE``
     - RW1C
     - 0
     - [0] result, [1] zeroize_done, [2] alert
   * - 0x00C
     - ``INTR_ENABLE``
     - RW
     - 0
     - [2:0] one enable per ``INTR_STATE`` bit
   * - 0x010
     - ``INTR_TEST``
     - WO
     - 0
     - [2:0] writing 1 sets the ``INTR_STATE`` bit
   * - 0x014
     - ``CMD``
     - WO
     - 0
     - [3:0] opcode, [6:4] slot, [11:8] parent, [15:12] policy. A write pushes a
       command
   * - 0x018
     - ``RESULT``
     - RO
     - 0
     - [7:0] status, [11:8] opcode, [31] valid. A read pops one result
   * - 0x01C
     - ``ZEROIZE``
     - WO
     - 0
     - [0] writing 1 starts a zeroize
   * - 0x020
     - ``DISCARDED``
     - RO
     - 0
     - [2:0] commands discarded by the last zeroize
   * - 0x024
     - ``NVM_BASE``
     - RW
     - 0
     - [31:6] record base address, [5:0] read as zero
   * - 0x028
     - ``BUS_RETRY``
     - RW
     - 3
     - [3:0] limit, restarts per burst
   * - 0x02C
     - ``PWR_TIMEOUT``
     - RW
     - 1000
     - [15:0] acknowledge timeout in cycles
   * - 0x030
     - ``PWR_SETTLE``
     - RW
     - 64
     - [15:0] settle cycles after the acknowledge
   * - 0x034
     - ``PWR_OFF``
     - RW
     - 256
     - [15:0] off cycles after the acknowledge falls
   * - 0x038
     - ``HEALTH_HW``
     - RW
     - 0x06BC0504
     - [12:0] min (1284), [28:16] max (1724) ones per readout
   * - 0x03C
     - ``HEALTH_STUCK``
     - RW
     - 1
     - [7:0] most stuck words allowed per readout
   * - 0x040
     - ``ALERT_CAUSE``
     - RO
     - 0
     - [3:0] recov: power, health, bus, sideload; [20:16] fatal: fsm, mismatch,
       fault, lockstep, keystream
   * - 0x044
     - ``ALERT_CLEAR``
     - WO
     - 0
     - [3:0] writing 1 clears the recoverable cause
   * - 0x048
     - ``VAULT_STATUS``
     - RO
     - 0
     - [7:0] slot valid, [15:8] slot locked, [16] root valid
   * - 0x04C
     - ``SLOT_POLICY``
     - RO
     - 0
     - [4s+3:4s] policy of slot s, zero for an empty slot
   * - 0x050
     - ``AGE_CTRL``
     - RW
     - 0x00000001
     - [0] enable, anti-aging writes and dwell; [31:16] dwell, extra cycles the
       request is held after the writes
   * - 0x060 to 0x07C
     - ``LABEL0`` to ``LABEL7``
     - RW
     - 0
     - Context label staged for the next push, ``LABELi`` holds label bits
       32i+31 to 32i
   * - 0x080
     - ``RO_CTRL``
     - RW
     - 0x012C0C00
     - [0] source, 0 PUF SRAM, 1 RO array; [11:8] gate, the exponent e of the
       gate length (10 to 12); [28:16] class0_max, most class 0 bits an RO
       enroll may have (300)
   * - 0x084
     - ``RO_THRESH_LO``
     - RW
     - 0x012D007B
     - [15:0] T1 (123), [31:16] T2 (301), class thresholds
   * - 0x088
     - ``RO_THRESH_HI``
     - RW
     - 0x000002AC
     - [15:0] T3 (684), class threshold
   * - 0x08C
     - ``RO_WINDOW_MIN``
     - RW
     - 0x00010000
     - [19:0] lowest count per gate cycle (1.0)
   * - 0x090
     - ``RO_WINDOW_MAX``
     - RW
     - 0x00080000
     - [19:0] highest count per gate cycle (8.0)
   * - 0x0A0 to 0x0BC
     - ``MEASURE0`` to ``MEASURE7``
     - RO
     - 0
     - Measurement register M, ``MEASUREi`` holds M bits 32i+31 to 32i
   * - 0x0C0 to 0x0FC
     - ``ATTEST_OUT0`` to ``ATTEST_OUT15``
     - RO
     - 0
     - Output of the last attest command that ended with ``OK``, x and y of Q or
       r and s, each as eight big-endian words (see Attestation output)

The configuration registers are ``NVM_BASE``, ``BUS_RETRY``, ``PWR_TIMEOUT``,
``PWR_SETTLE``, ``PWR_OFF``, ``HEALTH_HW``, ``HEALTH_STUCK``, ``AGE_CTRL`` and the
five ``RO_`` registers. They
can be written only while no command runs, so every readout of one command, the 16
of an enroll included, runs with the same values. ``STATUS.busy`` shows when a
command runs. It is set from the start of a command until the block is ready for
the next one, which after an enroll or a reconstruct includes the wipe of the work
RAM that follows the result (about 260 cycles). ``STATUS.busy`` is clear during a
zeroize, so configuration writes are accepted then. No register returns a key,
response, one-count, share, decoder value or Keccak state bit. ``ATTEST_OUT`` returns only the public key
Q or a signature.

``INTR_STATE.result`` is set when a result is posted, ``zeroize_done`` when a
zeroize completes and ``alert`` when a recoverable cause is newly set. If a set
event and a write-1-to-clear meet in one cycle, the bit stays set. A write meets
the event when its ready cycle is the cycle before the bit first reads as set. The
same holds for a recoverable cause and ``ALERT_CLEAR``, and a cause reads as set
from the cycle after its event (for ``sideload``, the cycle after the error
acknowledge).

Commands
--------

Software stages a label in ``LABEL0`` to ``LABEL7`` if the command needs one and
writes ``CMD``. The push captures the opcode, its fields and the 256-bit label into
a four-entry command queue. Commands run one at a time in push order. A command
leaves the queue when it starts, so four commands can wait behind a running one, and
``STATUS.cmd_count`` counts the waiting ones. A command
that runs to its end posts one result into a four-entry result queue, which software
pops by reading ``RESULT``. A command does not start while the result queue is
full, so no result is lost. A read of ``RESULT`` while the queue is empty pops
nothing.

.. list-table::
   :header-rows: 1
   :widths: 10 16 74

   * - Opcode
     - Name
     - Action
   * - 1
     - ENROLL
     - Read the SRAM 16 times, write the helper record to ``NVM_BASE``. Loads no
       key, and leaves the root key and the slots as they are
   * - 2
     - RECONSTRUCT
     - Read the SRAM once, fetch and check the record, load the root key on a
       matching tag
   * - 3
     - DERIVE
     - Fill ``slot`` from ``parent`` with ``policy`` and the staged label
   * - 4
     - LOCK
     - Refuse every later enroll, reconstruct, derive and MEASURE until reset
   * - 5
     - ATTEST_KEY
     - Derive the attestation key pair from the root key and place the public key Q
       in ``ATTEST_OUT``
   * - 6
     - ATTEST_SIGN
     - Sign M || D, D being the staged label, with the attestation key and place
       the signature (r, s) in ``ATTEST_OUT``
   * - 7
     - MEASURE
     - Extend the measurement register M with the staged label

A push is refused with ``o_pslverr`` when the queue is full, during a zeroize, after
a fatal alert, or when the opcode is not 1 to 7 or a derive names a parent other
than 0 to 7 or 8 (the root). A refused push leaves the queue unchanged. A push of
ATTEST_KEY, ATTEST_SIGN or MEASURE captures the staged label as a derive does (the
digest D of ATTEST_SIGN, the extend value of MEASURE, unused by ATTEST_KEY) and
ignores the slot, parent and policy fields.

The ``policy`` field holds [1:0] consumer port, [2] exportable and [3] lock.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Status
     - Name
     - Meaning
   * - 0x00
     - ``OK``
     - Command completed
   * - 0x01
     - ``ERR_POWER``
     - Power acknowledge timeout
   * - 0x02
     - ``ERR_HEALTH``
     - Readout failed a health test
   * - 0x03
     - ``ERR_BUS``
     - AHB ERROR after the retry limit
   * - 0x04
     - ``ERR_HEADER``
     - Record header wrong
   * - 0x05
     - ``ERR_DECODE``
     - No level-2 GMD trial passed (see GMD trials)
   * - 0x06
     - ``ERR_TAG``
     - Record tag mismatch
   * - 0x07
     - ``ERR_NO_ROOT``
     - Derive from the root, ATTEST_KEY or ATTEST_SIGN with no valid root
   * - 0x08
     - ``ERR_SLOT_LOCKED``
     - Derive into a locked slot
   * - 0x09
     - ``ERR_PARENT``
     - Derive from an empty or exportable slot, or with parent equal to slot
   * - 0x0A
     - ``ERR_LOCKED``
     - Command refused after LOCK
   * - 0x0B
     - ``ERR_FAULT``
     - A hardware fault was detected: a unit reported a status outside its
       defined set, or, inside the timed window, a stage ended off its count, a
       decision code held neither of its values, the decoder copies differed
       or the keystream check failed (see Timed window and Keystream check), or
       a check of an attest command failed (see Engine checks). The result is posted and the fatal cause ``fault`` is
       set, so the block zeroizes and refuses commands until reset
   * - 0x0C
     - ``ERR_RETRY``
     - ATTEST_SIGN gave r = 0 or s = 0. Nothing is written to ``ATTEST_OUT``, and
       the command can be pushed again (see Attest commands)

A command refused with ``ERR_LOCKED`` changes nothing. A reconstruct that runs
first clears the root key. It ends with ``OK`` and a valid root key,
or with an error and no root key. Slots are not changed by a reconstruct. A derive
is checked in this order: ``ERR_LOCKED``, ``ERR_SLOT_LOCKED``, ``ERR_PARENT``,
``ERR_NO_ROOT``. A failed derive changes no slot. LOCK always ends with ``OK``.
MEASURE, ATTEST_KEY and ATTEST_SIGN have one check each (see Attest commands).

Derive
~~~~~~

A derive replaces the key, policy and valid bit of its slot in one cycle, the cycle
before ``RESULT`` first shows the result. A sideload acknowledge before that cycle is
served from the old slot contents and one from that cycle on from the new contents.
A derived slot is never both a parent and exportable. An exportable slot is
delivered only on its consumer port, and a non-exportable slot only serves as a
parent. A locked slot keeps its contents until zeroize or reset.

Zeroize
~~~~~~~

Writing 1 to ``ZEROIZE`` (or a fatal alert) starts a zeroize. It does not queue and
posts no result. In its first cycle both shares of the root key and of all eight
slots, the public-key engine's registers and ``ATTEST_OUT`` are cleared, and from
then until the zeroize ends no key is loaded into the vault. The zeroize then ends
the running command without a result, empties the command queue, records the number
of discarded commands in ``DISCARDED``, drops the PUF SRAM and RO power requests and
the entropy request, clears both Keccak state shares, the cross terms, the key and
message shares, the keystream generator and the decoder registers, and wipes the
work RAM. It ends with ``INTR_STATE.zeroize_done``. The lock, the measurement
register M and the result queue are kept. An AHB burst in flight completes its
remaining beats, with read data discarded and write data driven as zero in every
data phase that starts from cycle 3 on, while a data phase already in its wait
states keeps its data. A second zeroize request while one runs is ignored. Sideload
requests during a zeroize get error acknowledges, also when the acknowledge comes
after the zeroize has ended.

``DISCARDED`` counts the queued commands and the running command if it has not
posted its result. A command that has posted its result and is still wiping the
work RAM when the zeroize starts is not counted.

For a zeroize written to ``ZEROIZE``, take the cycle in which ``o_pready`` completes
the write as cycle 0. ``o_puf_pwr_req``, ``o_puf_cs`` and ``o_puf_we`` are low and
``o_puf_wdata`` is zero from cycle 3 on, so a readout in progress ends at once with
no further write. ``o_ro_pwr_req``, ``o_ro_run`` and ``o_ro_cs`` are low and
``o_ro_group`` and ``o_ro_pair`` are zero from the same cycle. The off-time of each
domain then applies as after any other fall of its request.

A zeroize takes 260 cycles. From cycle 260 ``STATUS.zeroize_busy`` reads as clear and
``INTR_STATE.zeroize_done`` as set, in an idle block and under any sideload traffic.
A zeroize in a running command takes about as long, except that an AHB burst in
flight completes its remaining beats first, so NVM wait states can lengthen it.

Both Keccak state shares, the cross terms, the key and message shares and the
keystream generator's state are zero at the latest 64 cycles after cycle 0, the
bound within which the vault zeroizes every slot.

A result of ``ERR_FAULT`` is a fatal event. ``ALERT_CAUSE.fault`` (with
``ALERT_CAUSE.lockstep`` when the decoder copies differed, and with
``ALERT_CAUSE.keystream`` when the keystream check failed) and ``o_alert_fatal``
are set at the latest in the fourth cycle after the cycle in which
``RESULT`` first shows the result, and a zeroize starts as for any fatal alert. The
result stays in the result queue, and the command that posted it is not counted in
``DISCARDED``.

Timed window
~~~~~~~~~~~~

A reconstruct reads the SRAM, fetches the record and checks the header before its
timed window opens. The window opens with the last data beat of the record on the
AHB port (the cycle in which ``i_hready`` completes it) and closes with the cycle in
which ``RESULT`` first shows the result and ``INTR_STATE.result`` is set. The closing
cycle is always 3,468 cycles after the opening cycle, and this length depends on no
response bit, record bit, error pattern, outcome or fault. ``OK``, ``ERR_DECODE``,
``ERR_TAG`` and ``ERR_FAULT`` close the window at the same cycle. Sideload requests
and APB accesses do not change it. An RO reconstruct has the same window as an SRAM
one.

The block counts the cycles of the window from its opening and closes it by that
count. Inside the window the level-1 pass, the level-1 GMD trials with the digest
beside them, the level-2 pass, the level-2 GMD trials, the KDF, the HMAC and the tag
check each end at a fixed count. The outcome of the tag check stands only when every
one of them ended at its own count. If one ends early, late or not at all, the window
still closes at its fixed length, the root key and the datapath are cleared and the
result is ``ERR_FAULT``. A fault inside the window never leaves the block waiting,
and a fault outside the window count never changes the window's length.

The window count itself is a register. An upset of one of its bits moves the count,
and with it the window's end, by the value of that bit, and the result is always
``ERR_FAULT`` because no later stage then ends at its own count. The count is 1 in
the first cycle of the decode and reaches its end count, 3,463, two cycles before
``RESULT`` shows the result. Let the count be c when bit b flips. If that bit was 1, the
window is 3,468 + 2^b cycles long. If it was 0, the window is
3,468 - min(2^b, 3,463 - c) cycles long, and a count pushed past the end count
posts the result two cycles after the upset. The count has 12 bits, so the window
is between 1,420 and 5,516 cycles long under one such upset.

The result is ``ERR_FAULT`` also when a unit status outside its defined set was seen
inside the window, when one of the window's decision codes (see Decoder pair) holds
a value other than its two defined ones, when the two copies of the decoder
differed, or when the keystream check failed (see Keystream check). ``ERR_FAULT`` takes precedence over ``ERR_DECODE`` and ``ERR_TAG``, and the
root key is loaded only when every check holds its good value. The fatal alert and
its zeroize follow the posted result (see Zeroize), so they never change the
window's length.

Decoder pair
~~~~~~~~~~~~

The RM decoder and the GMD sequencer with its RS decoder are built twice. Copy A
does the work that the rest of the block sees. Copy B repeats every step of it
exactly two cycles later, on its own delayed copy of every input, and a comparator
checks every output of copy B against the same output of copy A two cycles
earlier. Every RM feed transfer carries its feed index, 47 x pass + block (0 to
93, pass 0 for level 1 and 1 for level 2), and each copy checks it against its own
count of transfers, so a transfer that is dropped or repeated before it reaches
both copies is caught as well. Any difference sets the
lockstep error, which only reset clears.

A lockstep error is a fatal event with the cause ``ALERT_CAUSE.lockstep``. Where it
is seen decides when the alert rises:

* Outside a timed window (the decoder idle, a command before its window, or the
  first three cycles of a window, before its decode starts),
  ``ALERT_CAUSE.lockstep`` and ``o_alert_fatal`` are set at the latest in the third
  cycle after the first cycle in which the copies differ, and a zeroize starts as
  for any fatal alert. A command that is running then ends without a result.
* Inside a timed window the error is held back until the window's end. The window
  runs to its fixed length, clears the root key and posts ``ERR_FAULT``.
  ``ALERT_CAUSE.lockstep`` and ``ALERT_CAUSE.fault`` and ``o_alert_fatal`` are then
  set at the latest in the fourth cycle after the cycle in which ``RESULT`` first
  shows the result, as for any ``ERR_FAULT``.

Either way no key is loaded from the decode, the vault is emptied by the zeroize
and commands are refused until reset. The cycle at which the copies first differ
depends only on what the decoder sees, the response masked by a fresh random
codeword, so it reveals nothing of the response or the key beyond the fact that a
fault was detected.

While the decoder is idle its clock is stopped and both copies hold their last
state. A fault that changes a register on either side of the compare (an output
register of copy B, or the last of the two delay registers that hold copy A's
outputs for the compare) is seen at once, with the timing of the first case above.
So is a fault that makes either copy busy, because it opens the decoder's clock. A
fault in any other register, copy A's output registers, the entries of copy B's
decoded word other than the one being read and the first delay register included,
changes no compared value while the clock is stopped. The next reconstruct either
overwrites the register before it is used, or uses it and sets the lockstep error
in its window. The clear at the end of every command also
overwrites it. The decoder never keeps such a register's value into a command
without comparing it.

The decision codes of the timed window are held as two complementary bits each:
the tag match (formed by two separate comparisons of the 224 tag bits), the record
of a unit status fault inside the window, and the schedule check of the window's
stages. Each has one good and one bad value, which differ in both bits, so one
upset of either gives a value that is neither and the window ends with
``ERR_FAULT``. The lockstep error is held the same way.

Response wipe
~~~~~~~~~~~~~

An enroll or reconstruct wipes the response as soon as the KDF has absorbed it.
Take the cycle in which the Keccak unit accepts the last of the 47 response lanes
as cycle 0. From the cycle in the table on, every register copy of the response r,
its shares, its one-counts, the codeword c, the mask codeword c_m and the decoded
words of both levels read zero (the PUF raw capture and write data registers and the lane A and
lane B registers of the encoder and the enrollment engine included), and so does
every work RAM row that held shares or counts. The
work RAM's read data register is zeroed one cycle after the rows.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Command
     - Registers
     - Work RAM rows
     - Read data register
   * - RECONSTRUCT
     - 3
     - 97 (rows 148 to 241)
     - 98
   * - ENROLL
     - 6 at the latest
     - 114 at the latest (rows 148 to 255)
     - 115 at the latest

In a reconstruct the wipe runs at a fixed point inside the timed window, which
keeps one length. The block starts it once, at the first of two events: the
rebuild reports its end, or the window count reaches the cycle in which the rebuild
ends in a working block. The bounds therefore hold whatever the encoder
does. A rebuild that is still running at that count is cut off by the clear, and
the reconstruct then ends with ``ERR_FAULT``. In an enroll the wipe ends before the
first NVM write of the record.

The Keccak unit's state shares, cross terms, key and message shares, the keystream
generator and the vault are not wiped, because the rest of the KDF, the HMAC and
the keys need them. The last response lane is lane 13 of the third KDF
block, so the root label, which fills the rest of that block, the padding block
and the last permutation still follow it.
Both state shares and the cross terms are zero from the cycle after the KDF ends,
where the state is reset for the HMAC. A zeroize or reset wipes the whole work RAM
instead.

Response and code
-----------------

Response
~~~~~~~~

The response r has 3,008 bits. PUF SRAM word w (0 to 93) bit b carries response
bit 32w + b. Response byte i holds bits 8i to 8i+7, bit 8i in the byte's least
significant position.

Enrollment reads the SRAM 16 times and counts the ones n (0 to 16) of every bit.
The majority bit is 1 for n > 8 and 0 for n < 8. For n = 8 it is a fresh entropy bit
(see Entropy order). The reliability class depends only on d = \|n - 8\|:

.. list-table::
   :header-rows: 1

   * - Class
     - d
     - Counts n
     - Weight
   * - 0
     - 0 to 1
     - 7 to 9
     - 0
   * - 1
     - 2 to 3
     - 5, 6, 10, 11
     - 1
   * - 2
     - 4 to 6
     - 2 to 4, 12 to 14
     - 3
   * - 3
     - 7 to 8
     - 0, 1, 15, 16
     - 7

The classes are symmetric about n = 8 and are stored in the public record, so they
reveal nothing about the majority value of a bit.

Code
~~~~

The response is bound to a generalized concatenated code of length 3,008. It is
split into 47 blocks of 64 bits. Block b (0 to 46) covers response bits 64b to
64b + 63, which are PUF words 2b and 2b + 1, and carries one RM(1,6) word built
from two values: a level-1 symbol a_b of 6 bits and a level-2 bit s_b. Bit k
(0 to 63) of the block's word is

    RM(a_b, s_b)[k] = parity(a_b AND k) XOR s_b

where k is taken as a 6-bit number. Bit k of block b meets response bit 64b + k,
which is bit k mod 32 of PUF word 2b + k div 32.

The symbols a_0 to a_46 form a codeword of the level-1 code and the bits s_0 to
s_46 a codeword of the level-2 code. The codeword c is this pair of words, and
RM(c) is the 3,008-bit string of the 47 block words. The map is linear, so
RM(c) XOR RM(c_m) = RM(c XOR c_m), where the XOR of two codewords is taken level by
level and is again a codeword.

Both levels use GF(2^6) with the field polynomial x^6 + x + 1 (0x43) and the
primitive element alpha = 0x02. Bit i of a 6-bit value is the coefficient of x^i.

Level-1 code
~~~~~~~~~~~~

The level-1 code is RS(47,39) over GF(2^6), a shortened RS(63,55) with t = 4 and
d = 9.

* Generator g(x) = (x - alpha^1)(x - alpha^2) ... (x - alpha^8), so the first
  consecutive root is alpha^1.
* Codeword symbol j (0 to 46) is the coefficient of x^(46-j) and is a_j. Symbols 0
  to 38 are the message, symbols 39 to 46 the parity, and the code is systematic:
  c(x) = m(x) x^8 + (m(x) x^8 mod g(x)). This is the symbol order of the
  ``reedsolo`` package with ``nsym = 8``, ``fcr = 1``, ``prim = 0x43``,
  ``generator = 2`` and ``c_exp = 6``.

Level-2 code
~~~~~~~~~~~~

The level-2 code is the binary subfield subcode of the level-1 code: the binary
words of length 47 whose bits, read as the elements 0 and 1 of GF(2^6), form an
RS(47,39) codeword. It is the BCH(63,39) code shortened to [47,23], with d >= 9.
Its generator is the product of the minimal polynomials of alpha^1, alpha^3,
alpha^5 and alpha^7:

    g2(x) = (x^6 + x + 1)(x^6 + x^4 + x^2 + x + 1)(x^6 + x^5 + x^2 + x + 1)(x^6 + x^3 + 1)

          = x^24 + x^23 + x^22 + x^20 + x^19 + x^17 + x^16 + x^13 + x^10 + x^9 + x^8
            + x^6 + x^5 + x^4 + x^2 + x + 1

which is 0x1DB2777 with bit i the coefficient of x^i. Codeword bit j (0 to 46) is
the coefficient of x^(46-j) and is s_j. Bits 0 to 22 are the message, bits 23 to
46 the parity, and the code is systematic: c2(x) = m2(x) x^24 + (m2(x) x^24 mod
g2(x)), with the arithmetic over GF(2).

Message
~~~~~~~

The message of a codeword has 257 bits, 39 level-1 symbols and 23 level-2 bits. It
comes from nine message words drawn from the entropy port (see Entropy order).
Message bit i (0 to 287) is bit i mod 32 of message word i div 32.

* Level-1 message symbol j (0 to 38) is message bits 6j + 5 to 6j, bit 6j in the
  symbol's least significant position.
* Level-2 message bit j (0 to 22) is message bit 234 + j. Bits 0 to 21 are
  therefore bits 10 to 31 of word 7, and bit 22 is bit 0 of word 8.
* Bits 1 to 31 of word 8 are not used.

The random codeword c of an enroll and the mask codeword c_m of a reconstruct are
both formed in this way.

Soft decoding
~~~~~~~~~~~~~

A reconstruct decodes the masked word y = r' XOR h XOR RM(c_m) in two passes over
the 47 blocks, one per level. In both passes block b hands the RM decoder its 64
bits y[k] and their classes. Bit k contributes v[k] = +w if y[k] = 0 and -w if
y[k] = 1, with w the weight of its class. For every u in 0 to 63

    F(u) = sum over k of v[k] (-1)^parity(u AND k)

Every F(u) fits in 10 bits signed, and every margin and reliability in 9 bits
unsigned.

In the level-1 pass the received symbol of block b is the u with the largest
\|F(u)\|, and among equal magnitudes the smallest u. Its margin is \|F(u)\| minus the
largest \|F(u')\| over all u' other than u, and is zero on a tie. The level-1 pass
decides no sign.

The level-2 pass runs after the level-1 decode below. Let a'_b be symbol b of the
decoded level-1 word. The correlation of block b is v_b = F(a'_b), formed from the
same 64 bits and classes. The received bit is 1 when v_b < 0 and 0 when v_b >= 0,
so a zero correlation gives 0, and its reliability is \|v_b\|.

GMD trials
~~~~~~~~~~

Each level runs five GMD trials on its received word of 47 symbols. At level 1 the
symbols are the received 6-bit symbols and the reliabilities their margins. At
level 2 the symbols are the received bits, read as the elements 0 and 1 of
GF(2^6), and the reliabilities are \|v_b\|. The blocks are ranked by reliability,
smallest first, and equal reliabilities by block position, smallest first. Trial i
(0 to 4) erases the first 2i positions of this ranking, so the trials erase 0, 2,
4, 6 and 8 symbols.

Each trial runs the errors-and-erasures decoder below on the received word and
produces a candidate word. A trial passes under these tests:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Level
     - A trial passes when
   * - 1
     - All eight syndromes of its candidate are zero
   * - 2
     - All eight syndromes of its candidate are zero and every candidate symbol
       is 0 or 1

The decoded word of a level is the candidate of its first passing trial in trial
order. The level-2 pass uses the decoded level-1 word, so it starts only after all
five level-1 trials. Every trial of both levels runs in full whatever the others
give.

Level-1 trial 4 erases eight symbols, as many as the code has parity symbols, so
its candidate is always a codeword and the level-1 decode never fails. A level-1
word beyond the code's reach gives a wrong decoded word, and the level-2 decode or
the tag check then fails. A level-2 candidate can be an RS(47,39) codeword with
symbols other than 0 and 1, in trial 4 as in the others. When no level-2 trial
passes, the decode fails and the reconstruct ends with ``ERR_DECODE``.

The decoded codeword c' is the pair of the two decoded words. It equals
c XOR c_m when the decode is right, and the rebuilt response is
h XOR RM(c') XOR RM(c_m).

Errors-and-erasures decoder
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both levels use this decoder with the same parameters. The received word is read as
the polynomial R(x) = sum of R_j x^(46-j). Its syndromes are S_k = R(alpha^k) for
k = 1 to 8. Erased position p has locator X = alpha^(46-p). The erasure positions
p_1 to p_delta are taken in ranking order.

The key equation is solved by exactly 8 iterations of an inversionless
Berlekamp-Massey recursion. Polynomials have 9 coefficients, index 0 to 8. Start
with Lambda(x) = 1, B(x) = 1, L = 0 and gamma = 1. For r = 1 to 8:

* If r <= delta (erasure step): Lambda(x) becomes Lambda(x) (1 + X_r x), B(x)
  becomes the new Lambda(x), and L becomes L + 1.
* Otherwise: Delta = sum over i = 0 to r-1 of Lambda_i S_(r-i). The new
  Lambda(x) is gamma Lambda(x) + Delta x B(x). If Delta is non-zero and
  2L <= r - 1 + delta, then B(x) becomes the old Lambda(x), L becomes
  r + delta - L and gamma becomes Delta. Otherwise B(x) becomes x B(x).

Products in x drop the coefficient of x^9. Then
Omega(x) = S(x) Lambda(x) mod x^8 with S(x) = S_1 + S_2 x + ... + S_8 x^7.
For every position j (0 to 46) with X_j = alpha^(46-j), if Lambda(X_j^-1) = 0 the
error value is e_j = Omega(X_j^-1) / Lambda'(X_j^-1), where Lambda' is the formal
derivative. Division by zero gives zero. Otherwise e_j = 0. The candidate is
R_j XOR e_j for every j.

This decoder corrects every pattern of tau errors and delta erasures with
2 tau + delta <= 8. Beyond that its candidate is whatever the steps above give,
and the pass test and the tag decide.

Helper record
-------------

The record has 296 words of 32 bits (9,472 bits, 148 rows of 64 bits). Word 2i is
bits 31:0 of row i and word 2i + 1 bits 63:32. Word k is stored at
``NVM_BASE + 4k``. Record byte i is byte i mod 4 of word i div 4, which is also
byte i mod 8 of row i div 8.

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - Bytes
     - Rows
     - Content
   * - 0
     - 0
     - Format version, 0x01
   * - 1
     - 0
     - Code and source. Bits 3:0 are the code, 2 for the generalized concatenated
       code of this release. Bits 7:4 are the source, 0 for the PUF SRAM and 1 for
       the RO array
   * - 2 to 3
     - 0
     - Record length in words, 296, little-endian
   * - 4 to 31
     - 0 to 3
     - Tag, bytes 0 to 27 of the HMAC
   * - 32 + 24b to 39 + 24b
     - 4 + 3b
     - Offset h = r XOR RM(a_b, s_b) of block b. Row bit k is offset bit 64b + k
   * - 40 + 24b to 55 + 24b
     - 5 + 3b, 6 + 3b
     - Classes of block b. Row 5 + 3b + q bits 2i+1 to 2i hold the class of
       response bit 64b + 32q + i, which is bit i of PUF word 2b + q
   * - 1,160 to 1,183
     - 145 to 147
     - Pad, zero

The header word is therefore 0x01280201 for a record of the PUF SRAM and
0x01281201 for a record of the RO array. The digest and the tag cover it, so they
cover the source. A reconstruct fails with ``ERR_HEADER``, before its window, when
the header word differs from that of the source selected by ``RO_CTRL.source``. A
record with another code or another length, such as a record of release 1.x with
code 1 and 536 words, fails in this way. A reconstruct checks the header once the
fetch has ended, so a wrong header still fetches the whole record, and a bus failure
ends with ``ERR_BUS``.

The three pad rows make the record 18 INCR16 bursts and one INCR8 burst long.
Enrollment writes them as zero, and a reconstruct fetches them with the rest. The
digest and the tag cover them like every other row, so a record whose pad rows are
not zero fails with ``ERR_TAG``.

Keys and tag
------------

All hashing follows FIPS 202 with its byte order. A 256-bit key k[255:0] is 32
bytes, byte i being k[8i+7:8i].

* Root label: the 32 bytes of the ASCII text ``Igil-PUF root key`` followed by 15
  zero bytes.
* KDF: SHAKE256(r || root label), 64 bytes out. Bytes 0 to 31 are the root key
  K_root and bytes 32 to 63 the tag key K_tag. The message is the 376 response
  bytes followed by the 32 label bytes. These 408 bytes fill exactly three blocks
  of 136 bytes, so the padding takes a fourth block.
* Digest: D = SHA3-256 of the 1,184 record bytes with bytes 4 to 31 (the tag) set
  to zero. The record fills eight blocks of 136 bytes and 96 bytes of a ninth,
  which also takes the padding.
* Tag: HMAC-SHA3-256(K_tag, D) as in RFC 2104 with a 136-byte block, truncated to
  its first 28 bytes.
* Derive: the slot key is the first 32 bytes of
  SHAKE256(parent key || label || policy byte || slot byte || six zero bytes).
  Label byte i is byte i mod 4 of ``LABEL`` word i div 4 at the push, the policy
  byte is the 4-bit policy field, and the slot byte the destination slot.

Enrollment computes the KDF, keeps K_tag, writes the record with its tag and
discards both keys. A reconstruct computes the same values from the decoded
response, and the root key becomes valid only when all 224 tag bits match. The tag
comparison always covers every bit.

Attestation
-----------

The block holds an ECDSA key pair on the NIST P-256 curve (FIPS 186-5), derived
from the root key each time it is needed and never stored. You read the public key
Q once with ATTEST_KEY, for the device certificate. For each attestation statement
(a verifier's challenge, for example) you stage its 32-byte digest D in ``LABEL0``
to ``LABEL7`` and push ATTEST_SIGN. The block signs the 64-byte message M || D,
where M is the measurement register, so the signature is a standard ECDSA
signature with SHA3-256 that any verifier checks with Q, M and D. The private key d
never leaves the public-key engine, and no register returns it or any value
derived from it other than Q and the signature.

Measurement register
~~~~~~~~~~~~~~~~~~~~

M has 256 bits and reads in ``MEASURE0`` to ``MEASURE7``, ``MEASUREi`` holding
M[32i+31:32i]. As a message, M byte i is M[8i+7:8i], which is byte i mod 4 of
``MEASURE`` word i div 4, the convention of the labels. Reset sets M to zero.

MEASURE extends M with the label V staged at its push:

.. code-block:: text

   M = SHA3-256(M || V)

The message is the 32 bytes of M followed by the 32 bytes of V, and digest byte i
becomes M byte i. M changes only in the cycle in which a MEASURE posts ``OK``. A
MEASURE that ends without a result leaves it unchanged, and a read of ``MEASURE0``
to ``MEASURE7`` during the command returns the old value.

After LOCK, MEASURE ends with ``ERR_LOCKED``, so M is frozen until reset. A
zeroize and a fatal alert keep M, and only reset clears it, so software cannot
clear M and extend it again to a value of its choice. Boot code is expected to
extend M with the digest of each stage before that stage runs and to push LOCK
when the last trusted stage is done. A verifier recomputes M from the list of
extend values V_1 to V_j, starting from M_0 = 0, M_i = SHA3-256(M_(i-1) || V_i).

Attest commands
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 22 30 32

   * - Command
     - Check
     - Results
     - ``ATTEST_OUT``
   * - MEASURE
     - ``ERR_LOCKED`` after LOCK
     - ``OK``, ``ERR_LOCKED``
     - Unchanged
   * - ATTEST_KEY
     - ``ERR_NO_ROOT`` without a valid root key
     - ``OK``, ``ERR_NO_ROOT``, ``ERR_FAULT``
     - Cleared at the start, Q on ``OK``
   * - ATTEST_SIGN
     - ``ERR_NO_ROOT`` without a valid root key
     - ``OK``, ``ERR_NO_ROOT``, ``ERR_RETRY``, ``ERR_FAULT``
     - Cleared at the start, (r, s) on ``OK``

As for every command, a unit status outside its defined set also gives
``ERR_FAULT``. The engine's defined statuses are OK for ATTEST_KEY, and OK and
retry (r or s zero) for ATTEST_SIGN, so a retry status in an ATTEST_KEY gives
``ERR_FAULT``. LOCK refuses neither attest command, because runtime firmware still
has to attest after the key hierarchy and M are frozen. A command that its check
refuses draws no entropy and changes nothing other than ``ATTEST_OUT``, which every
ATTEST_KEY and ATTEST_SIGN clears in its first cycle, whatever its outcome.

``ERR_RETRY`` means that r or s came out zero, which happens with a probability of
about 2^-256. Nothing is written to ``ATTEST_OUT``, no alert is raised and the root
key stays valid, so you push ATTEST_SIGN again and its fresh entropy gives a new
nonce. ``ERR_FAULT`` means that a check of the engine failed (see Engine checks).
It takes precedence over ``ERR_RETRY`` and follows the rules of every ``ERR_FAULT``
result (see Zeroize).

Attestation output
~~~~~~~~~~~~~~~~~~

``ATTEST_OUT0`` to ``ATTEST_OUT15`` hold 512 bits. Words 0 to 7 hold the first
value (x of Q, or r) and words 8 to 15 the second (y of Q, or s), each big-endian:

.. code-block:: text

   ATTEST_OUTi     = first[255-32i : 224-32i]     (i = 0 to 7)
   ATTEST_OUT(8+i) = second[255-32i : 224-32i]

Read as big-endian 32-bit words in register order, they give the 64-byte string
x || y, which is the SEC 1 uncompressed point without its leading 0x04 byte, or
r || s. For Q = G, for example, ``ATTEST_OUT0`` reads 0x6B17D1F2 and
``ATTEST_OUT15`` reads 0x37BF51F5.

``ATTEST_OUT`` is cleared in the first cycle of every ATTEST_KEY and ATTEST_SIGN, by
a zeroize in its first cycle and by reset. It is written only in the cycle in which
an attest command posts ``OK``, so it reads zero while an attest command runs and
after ``ERR_NO_ROOT``, ``ERR_RETRY`` and ``ERR_FAULT``. Once ``RESULT`` has returned
an ``OK`` result of an attest command, ``ATTEST_OUT`` holds that command's output
until the next ATTEST_KEY or ATTEST_SIGN starts. Other commands leave it unchanged.

Note that an attest command clears the output of the one before it when it starts.
Read ``ATTEST_OUT`` after each attest result and before you push the next attest
command. If two attest commands are queued back to back, the first one's output may
be gone before you read it.

Curve
~~~~~

The curve is y^2 = x^3 - 3x + b over GF(p), with a prime number n of points and the
base point G = (x_G, y_G):

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Value
     - Hex
   * - p
     - FFFFFFFF 00000001 00000000 00000000 00000000 FFFFFFFF FFFFFFFF FFFFFFFF
   * - n
     - FFFFFFFF 00000000 FFFFFFFF FFFFFFFF BCE6FAAD A7179E84 F3B9CAC2 FC632551
   * - b
     - 5AC635D8 AA3A93E7 B3EBBD55 769886BC 651D06B0 CC53B0F6 3BCE3C3E 27D2604B
   * - x_G
     - 6B17D1F2 E12C4247 F8BCE6E5 63A440F2 77037D81 2DEB33A0 F4A13945 D898C296
   * - y_G
     - 4FE342E2 FE1A7F9B 8EE7EB4A 7C0F9E16 2BCE3357 6B315ECE CBB64068 37BF51F5

Key derivation
~~~~~~~~~~~~~~

The attestation labels are 32 bytes each, an ASCII text padded with zero bytes
like the root label:

* Key label: ``Igil-PUF attest key`` followed by 13 zero bytes.
* Nonce label: ``Igil-PUF attest nonce`` followed by 11 zero bytes.

c_d is the first 48 bytes of SHAKE256(K_root || key label), read as a big-endian
integer (byte 0 most significant). The message is the 32 bytes of the root key, in
the order of Keys and tag, followed by the 32 label bytes. The private key is

.. code-block:: text

   d = (c_d mod (n - 1)) + 1

which lies in 1 to n - 1 (the method of FIPS 186-5, Appendix A.2.1, with the KDF
output as its random bits), and the public key is Q = dG. c_d is the same in every
command, so the engine does not reduce it as it is. It reduces the 448-bit value
c_d + rho (n - 1), with rho a fresh 64-bit entropy value, and adds 1. The residue
is the same, so d is the same in every command, but no two commands reduce the same
value.

Signature
~~~~~~~~~

ATTEST_SIGN hashes the message:

.. code-block:: text

   e = SHA3-256(M || D)

M is the value that the register holds when the command runs, after every command
pushed before it. D is the label staged at the push, label byte i being byte i mod
4 of ``LABEL`` word i div 4. e is the digest read as a big-endian integer, its
leftmost 256 bits as FIPS 186-5 takes them. The arithmetic uses e mod n, formed by
one conditional subtraction, because e can be n or more.

The nonce is hedged. c_k is the first 48 bytes of

.. code-block:: text

   SHAKE256(K_root || nonce label || e bytes || nonce entropy bytes)

read big-endian, and k = (c_k mod (n - 1)) + 1. The message has 128 bytes, so it
takes one block. The e bytes are the 32 digest bytes as the hash gave them, and the
nonce entropy bytes are the eight nonce words, byte 4i + j being bits 8j+7:8j of
word i. c_k is reduced as it is, without blinding. If the entropy source fails, the
nonce becomes deterministic but is still secret and different for every message
(as in RFC 6979). While the source works, a message signed twice gets two nonces
and two signatures.

The signature is

.. code-block:: text

   R = kG,  r = x_R mod n
   s = (beta k)^-1 ((beta r) d + beta e) mod n

with x_R the affine x of R. x_R is below p, which is below 2n, so r takes one
conditional subtraction. s equals k^-1 (e + r d) mod n. The blinding value beta
makes sure that d is only ever multiplied by a fresh random factor, never by the
known r. The engine computes s twice: s_1 from the first copies of d and k with
beta_1, and s_2 from the second copies with beta_2. The result is ``ERR_RETRY``
when r = 0 or s = 0, and ``OK`` with r and s in ``ATTEST_OUT`` otherwise. Every
inverse modulo n is x^(n-2), by Fermat's theorem.

Scalar multiplication
~~~~~~~~~~~~~~~~~~~~~

Both attest commands compute one point, R = kG for ATTEST_SIGN and Q = dG for
ATTEST_KEY. Below, k stands for either scalar. The engine runs a Montgomery
ladder over exactly 320 bits of the blinded scalar

.. code-block:: text

   k' = k + m n

with m a fresh 64-bit entropy value. k' is below 2^320 and k'G = kG.

The ladder works on projective points (X : Y : Z) of Y^2 Z = X^3 - 3 X Z^2 + b Z^3,
which stand for the affine point (X / Z, Y / Z), with Z = 0 for the point at
infinity. It starts from

.. code-block:: text

   R0 = (0 : lambda : 0)
   R1 = (lambda x_G : lambda y_G : lambda)

with lambda a fresh random value from 1 to p - 1. Each step takes one bit b of k',
from bit 319 down to bit 0:

1. If b = 1, R0 and R1 are swapped.
2. R1 becomes R0 + R1 by Algorithm 4 and R0 becomes 2 R0 by Algorithm 6 of Renes,
   Costello and Batina, "Complete addition formulas for prime order elliptic
   curves" (2016), the formulas for a = -3, both computed from the points left
   by step 1.
3. If b = 1, R0 and R1 are swapped back.

The formulas are complete on a curve of prime order, so the point at infinity and
the leading zero bits of k' take the same sequence as every other value. The
coordinates after each step are exactly those that the two algorithms give
(Algorithm 6 gives the same coordinates as Algorithm 4 with two equal inputs). After
the last step R0 = k'G and R1 = R0 + G. The swap is a masked select on the data,
never a RAM address or a branch that depends on b, and the 320 swap bits form the
executed scalar, which equals k'.

The affine result is x = X Z^(p-2) mod p and y = Y Z^(p-2) mod p, again by
Fermat's theorem.

Blinding values
~~~~~~~~~~~~~~~

An attest command draws its blinding values as whole words from the entropy port
(see Entropy order). A value of several words takes word 0 as its least
significant 32 bits.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Value
     - Use
   * - m
     - Scalar blinding, k' = k + m n, m from 0 to 2^64 - 1
   * - lambda
     - Projective start point, lambda = (L mod (p - 1)) + 1 with L the 256-bit
       value of its words
   * - rho
     - Reduction of c_d + rho (n - 1), rho from 0 to 2^64 - 1
   * - Nonce entropy
     - 32 message bytes of the nonce (see Signature)
   * - beta_1, beta_2
     - Blinding of the two s computations, beta_j = (B_j mod (n - 1)) + 1 with
       B_j the 256-bit value of its words

None of these values changes Q or a signature except the nonce entropy, which
changes the nonce.

Keccak operations
~~~~~~~~~~~~~~~~~

Every hash of a MEASURE or an attest command runs in the masked Keccak unit, in
this order:

.. list-table::
   :header-rows: 1
   :widths: 16 24 60

   * - Command
     - Operations
     - Message and output
   * - MEASURE
     - One SHA3-256
     - M || V, 64 bytes. Output: the next M
   * - ATTEST_KEY
     - Two SHAKE256
     - K_root || key label, 64 bytes each. Output: c_d, once for each copy of d
   * - ATTEST_SIGN
     - Two SHAKE256, one SHA3-256, two SHAKE256
     - K_root || key label twice, giving c_d for each copy of d. M || D, giving
       e. K_root || nonce label || e bytes || nonce entropy bytes twice, 128
       bytes each, giving c_k for each copy of k

The root key enters each derive in its two shares, as it does in a derive from the
root (see Masking). The keystream generator is seeded once per command, from the
six seed words, before the command's first Keccak operation. Every operation of the
command then runs in that one seeded session, with no unit clear between
operations, and the generator is cleared after the last one. The keystream check
therefore never meets an unseeded generator in a working block.

Engine checks
~~~~~~~~~~~~~

A fault that still leaves a valid point or a consistent signature is the dangerous
one. A biased nonce, a stuck bit of d or a flipped swap in one ladder step each
reveal d from a few signatures. Every value that the output depends on is therefore
computed twice or checked against an invariant of its own. The first copies of d and
k feed the ladder and s_1, and the second copies the executed scalar check and s_2.

.. list-table::
   :header-rows: 1
   :widths: 18 18 64

   * - Check
     - Commands
     - Condition
   * - d
     - Both
     - The two copies of d are equal in all 256 bits
   * - k
     - ATTEST_SIGN
     - The two copies of k are equal in all 256 bits
   * - Executed scalar
     - Both
     - The 320 swap bits, taken where the select uses them, equal k_2 + m n (or
       d_2 + m n), formed from the second copy
   * - Base point
     - Both
     - The base point from the engine's constant table is on the curve, checked
       before the ladder
   * - Curve
     - Both
     - R0 after the ladder satisfies Y^2 Z = X^3 - 3 X Z^2 + b Z^3
   * - Z
     - Both
     - Z of R0 after the ladder is not zero, which the curve check alone does not
       show, because the point at infinity satisfies the equation
   * - Ladder
     - Both
     - R1 = R0 + G after the ladder, compared in projective form
   * - s
     - ATTEST_SIGN
     - s_1 = s_2 in all 256 bits
   * - Output
     - Both
     - The engine's output register, checked from its own contents after it is
       loaded: its r and s equal the engine's r and s_2 (ATTEST_SIGN), or its
       (x, y) satisfies y^2 = x^3 - 3x + b (ATTEST_KEY)

A check that does not apply to a command holds its good value. Each result is held
as two complementary bits, like the decision codes of the timed window, and the
command can post ``OK`` or ``ERR_RETRY`` only when every check holds its good
value. Otherwise, or when the engine reports a status outside its defined set, the
command posts ``ERR_FAULT`` at its usual cycle, nothing is written to
``ATTEST_OUT``, and the fatal cause ``fault`` and the zeroize follow as for every
``ERR_FAULT``.

Timing
~~~~~~

The count of an attest command or a MEASURE runs from the cycle in which the
acknowledge of its last entropy word is taken to the cycle in which ``RESULT`` first
shows its result. The count is one constant per opcode, at most 2,500,000 cycles:

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Command
     - Constant
     - Cycles
   * - MEASURE
     - ``CYCLES_MEASURE``
     - 198
   * - ATTEST_KEY
     - ``CYCLES_ATTEST_KEY``
     - 2,003,047
   * - ATTEST_SIGN
     - ``CYCLES_ATTEST_SIGN``
     - 2,163,538

The count is the same for every root key, M, D and entropy value, and for ``OK``,
``ERR_RETRY`` and ``ERR_FAULT``. The entropy source may
withhold an acknowledge for any number of cycles before the count starts, and
sideload requests and APB accesses do not change the count. The engine's
instruction sequence and every work RAM address it uses are the same for every
value.

Clearing
~~~~~~~~

When an attest command posts its result, every work RAM row that the engine used,
the work RAM's read data register and every register of the engine other than its
output register read zero. This covers c_d, c_k, d, k, k', e, the blinding values,
the ladder's points, the ALU's operands and the executed scalar, and it holds for
every result. All of them are cleared before ``ATTEST_OUT`` is loaded, and
``ATTEST_OUT`` is loaded from the output register alone, which holds the checked r
and s or the affine Q and nothing else. The engine zeroes every row that held a
secret before it loads its output register, so an upset of that load's row address
can bring only a zero or a public value into it, and the output check then fails.
The output register is cleared at the end of the command, before the next command
starts.

A zeroize, a fatal alert or a reset in the middle of an attest command ends it
without a result. The engine's registers and ``ATTEST_OUT`` are cleared in the
zeroize's first cycle, and the work RAM is wiped as in every zeroize (see Zeroize).
M is kept by a zeroize and a fatal alert and cleared by reset.

Masking
-------

Every value that depends on the response or on a key is held in two Boolean
shares, A and B, from the lane outputs of the encoder and the enrollment engine to
the sideload acknowledge register. Either share alone is independent of the secret,
and only their XOR carries it. This covers the Keccak state, the tag key register,
the message register (the record digest and then the HMAC inner hash), the root key
and every slot key in the vault, and the parent key lanes of a derive. Public data
enters share A only, with share B zero: the record stream, the root and context
labels, the policy lane, the padding, the HMAC pads and the round constants.

The Keccak unit computes chi with domain-oriented masking. Each of the two
cross-share products of an AND is combined with one fresh random bit and registered
before it is added to its own share. The random bits come from a keystream
generator of eight Trivium instances with distinct initialization vectors, seeded
from the entropy port at the start of every enroll, reconstruct, derive, MEASURE
and attest command (see Entropy order). After its warm-up the generator steps once in every cycle in which
the Keccak unit is busy and in no other. Every random bit masks one AND of chi, in
both of its cross terms, or one lane, in both of its shares, and no bit serves two
ANDs, two lanes or two cycles. Its state is zero after reset,
after the unit clear at the end of an enroll or reconstruct, after a zeroize, and
after a derive, a MEASURE or an attest command.

Each lane that carries response or key shares takes one fresh 64-bit word u of the
generator into both shares before the lane registers. The encoder's rebuild lanes
are (A XOR u, B XOR u), the enrollment engine's response lanes (r XOR u, u), and the
vault's parent key lanes (A XOR u, B XOR u). The XOR of a lane pair is unchanged,
so keys, tags and statuses are those of an unmasked block.

Keystream check
~~~~~~~~~~~~~~~

A generator whose state is zero gives zero masks while every key still comes out
right, so the block checks the generator in hardware. A keystream fault is either
of these:

* a cycle in which the Keccak unit is busy while the generator is not seeded (its
  seed draw and warm-up not complete since the last reset, clear or zeroize);
* a generator step whose 464 used bits (the 400 chi bits and the 64-bit refresh
  word) are all zero.

A seeded generator gives an all-zero step with probability 2^-464, so the check
has no false alarm in practice. The fault is held as two complementary bits that
only reset clears, like the lockstep error, and it is a fatal event with the cause
``ALERT_CAUSE.keystream``. Where it is seen decides when the alert rises, as for the
lockstep error:

* Outside a timed window (an enroll, a derive, a MEASURE, an attest command, or a
  reconstruct before its decode starts), ``ALERT_CAUSE.keystream`` and ``o_alert_fatal`` are set at the latest in
  the fourth cycle after the faulty cycle, and a zeroize starts as for any fatal
  alert. The running command ends without a result, and no key or slot is loaded.
  A derive is the one exception, at its end: the slot is written and the result is
  posted in the Keccak unit's last busy cycle and the cycle after it, and neither
  cycle uses a generator bit. A fault first seen in the last busy cycle lets the
  derive post its result and load its slot, and a sideload acknowledge in the post
  cycle can still carry the new key. A fault first seen in the cycle before posts
  no result, and the slot holds the new key for one cycle, in which the zeroize
  already refuses every acknowledge. The zeroize clears the slot in either case,
  and the key is correct, because the masks of every earlier cycle were checked.
* Inside a timed window the fault is held back until the window's end. The window
  runs to its fixed length, clears the root key and posts ``ERR_FAULT``.
  ``ALERT_CAUSE.keystream``, ``ALERT_CAUSE.fault`` and ``o_alert_fatal`` are then
  set at the latest in the fourth cycle after the cycle in which ``RESULT`` first
  shows the result, as for any ``ERR_FAULT``.

The check never changes the window's length, and a working generator never sets
it.

The secret is held unmasked at these points only:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Point
     - Reason
   * - PUF raw capture and write data registers
     - The health tests need the plain word, and its Hamming weight is exposed by
       their count of ones anyway (see Anti-aging writes).
   * - RO counts, differences, sums and compare results
     - The classes and the bits are computed from plain counts (see RO health
       tests).
   * - Enroll one-counts, the enrollment engine's response register, the
       encoder's codeword during an enroll (with the public offset it gives r), and
       the RO enroll's response in the work RAM
     - Enrollment runs once in a trusted environment.
   * - Record digest and tag
     - Both are public values of the record. The tag is combined from its shares
       when it is stored and compared in plain with the record's tag.
   * - Sideload acknowledge data
     - The port carries the plain key, so the shares meet in its register for the
       acknowledge cycle. Each share is gated by the granted request before the
       two are combined, so they meet only for an acknowledge that carries a key.
   * - Public-key engine input from the Keccak unit (c_d, c_k, e and the next M)
     - The engine computes on plain values, so the two output shares are joined
       at its input.
   * - d, k, k', c_d, c_k, the blinding values and the point coordinates in the
       engine's registers and the work RAM
     - The engine's arithmetic is not masked, so d is held in plain. The fixed
       instruction sequence protects these values against timing and simple power
       analysis, and the blinded scalar k + m n, the random projective start
       point, the blinded reduction of c_d and the blinded mod-n arithmetic
       against differential power analysis (see Attestation).
   * - Lanes that the engine sends to the Keccak unit (M, D, the labels, the e
       bytes and the nonce entropy)
     - They enter share A with share B zero. All but the nonce entropy are public,
       and the nonce entropy is hashed together with the root key, so it reveals
       nothing of k.

The masking protects against an attacker who observes one register at a time.
Glitches, coupling between wires and combinations of several observations are not
covered, as the known issues describe.

Entropy order
-------------

The model must take entropy words in the order the block draws them.

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - Command
     - Words
     - Use
   * - ENROLL
     - 9
     - Message words 0 to 8 of the random codeword c (see Message)
   * -
     - 2
     - Seed of the share mask generator
   * -
     - 6
     - Seed of the keystream generator
   * -
     - 94
     - Tie words, drawn in PUF word order. Bit b of tie word w decides response
       bit 32w + b when its one-count is exactly 8 (PUF SRAM) or its sum S is 0
       (RO array)
   * - RECONSTRUCT
     - 9
     - Message words 0 to 8 of the mask codeword c_m
   * -
     - 2
     - Seed of the share mask generator
   * -
     - 6
     - Seed of the keystream generator
   * - DERIVE
     - 6
     - Seed of the keystream generator, drawn once the derive checks pass
   * - MEASURE
     - 6
     - Seed of the keystream generator, drawn once the lock check passes
   * - ATTEST_KEY
     - 6
     - Seed of the keystream generator, drawn once the root check passes
   * -
     - 2, 8, 2
     - m, lambda and rho (see Blinding values)
   * - ATTEST_SIGN
     - 6
     - Seed of the keystream generator, drawn once the root check passes
   * -
     - 2, 8, 2, 8, 8, 8
     - m, lambda, rho, the nonce entropy, beta_1 and beta_2 (see Blinding values)

An enroll draws its message and seed words, 17 in all, before the first readout. With the PUF
SRAM it draws its tie words during the majority pass, after all 16 readouts have
passed their health tests. With the RO array it draws tie word g during the
readout, after the 16th measurement of group g and whatever its data, so an RO
enroll that reaches the end of its readout has drawn all 111 words, even one that
then fails a health test. A reconstruct draws all 17 words before its readout, so
no word is drawn inside its timed window. A derive draws its six seed words after
its checks pass and before the Keccak unit starts, and a derive that its checks
refuse draws none. MEASURE, ATTEST_KEY and ATTEST_SIGN draw every word, 6, 18 and 42
in all, after their check passes and before their first Keccak operation, and one
that its check refuses draws none. LOCK draws no entropy. A command that fails stops drawing at the
point where it fails, so an enroll that fails a readout has drawn 17 words.

The block waits as long as the entropy source withholds an acknowledge, in a seed
draw as in every other draw. A command therefore never runs the Keccak unit, and a
reconstruct never opens its window, without a seeded keystream generator. A zeroize
during such a wait ends the command without a result, and a reset ends it as well.
The seed words never change a key, a tag or a status, because the generator's
output only masks values that are later combined again. They only move the
position of the words drawn after them. The mask codeword does not change a correct result, but it
decides which candidate wins a tie in the soft decoder, because the decoder works
on the masked word y = r' XOR h XOR RM(c_m), which equals RM(c XOR c_m) plus the
error pattern.

Health tests
------------

Each readout is tested on its raw words before they are split into shares. The
RO array has tests of its own in addition (see RO health tests).

* Bias: the readout fails if its number of ones is below ``HEALTH_HW.min`` or above
  ``HEALTH_HW.max``.
* Stuck words: a word is stuck if it is all zeros, all ones or equal to the word
  before it in the readout. The readout fails if more than ``HEALTH_STUCK`` words
  are stuck.

A failed test ends the command with ``ERR_HEALTH`` and sets the recoverable cause
``health``. An all-zero SRAM fails both tests, and an SRAM that returns one
constant word fails the stuck-word test.
