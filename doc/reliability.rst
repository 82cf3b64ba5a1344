Reliability
===========

The key is reconstructed from one readout through the RM(1,7) soft decoder and the
RS(44,32) GMD decoder. The requirement is a key error rate P_err of at most 10^-9
when the PUF SRAM has a mean bit error probability p_b of 0.15, and when the
ring-oscillator array has lambda = 0.0378. You measure the RM symbol error rate on
the model of each source and bound P_err from it.

SRAM model
----------

The model gives every cell a one-probability p_i = Phi(a_i) with a_i drawn from
N(mu, s), as in "Channel Coding for Hardware-Intrinsic Security", Section 3.1, and
every power-up samples every cell on its own. For an unbiased array (mu = 0) the
mean of min(p_i, 1 - p_i) is arctan(1/s) / pi, which gives the spread for each
error rate.

.. list-table::
   :header-rows: 1

   * - Mean p_b
     - mu
     - s
     - lambda1 = 1/s
   * - 0.15
     - 0
     - 1.9626
     - 0.5095
   * - 0.22
     - 0
     - 1.2088
     - 0.8273

``dv/model/README.rst`` describes the model and its testbench form.

Symbol error rate
-----------------

``make py-reliability`` runs ``dv/model/reliability.py``. For each error rate it
enrolls 455 model devices (16 readouts, majority with random tie bits, classes
from the one-counts and a random codeword), takes one more readout of each device
and soft-decodes the masked word y = r' XOR h XOR RM(c_m) with a random mask
codeword. The first 20,000 decoded symbols are compared with c XOR c_m. The script
checks its vectorized decoder against ``igp_model.rm.decode`` on the symbols of the
first device.

The key error rate follows from the block error formula (2.24) of the same
dissertation, Section 2.3.2, applied to symbols with t = 6:

    P_err = sum over i = 7 to 44 of C(44, i) p_s^i (1 - p_s)^(44 - i)

When no symbol error is seen, p_s is replaced by its one-sided 95% upper bound
3/20,000. The bound ignores the erasure trials of the GMD decoder, so it is
pessimistic.

.. list-table::
   :header-rows: 1

   * - Mean p_b
     - Symbols
     - Symbol errors
     - Smallest margin
     - p_s used
     - P_err
     - Measured by
   * - 0.15
     - 20,000
     - 0
     - 146
     - 1.5 x 10^-4 (bound)
     - 6.5 x 10^-20
     - ``make py-reliability``
   * - 0.22
     - 20,000
     - 0
     - 10
     - 1.5 x 10^-4 (bound)
     - 6.5 x 10^-20
     - ``make py-reliability``

Both meet 10^-9. Note that the smallest margin at 0.22 (10 of a full-scale 896)
is far below the one at 0.15, so 0.22 is much nearer the decoder's limit. With
20,000 symbols the measurement can show no p_s below 1.5 x 10^-4, so both rows give
the same P_err. The script fails when P_err at 0.15 is above 10^-9.

Ring-oscillator array
---------------------

The RO model follows Section 3.2 of "Channel Coding for Hardware-Intrinsic
Security". Every oscillator of a device has a frequency drawn once from
N(200 MHz, sigma_PV), and every measurement adds noise drawn from
N(0, sigma_NOISE) to each oscillator. A count is floor((f + noise) / 80 x G + phi)
with G = 2^e gate cycles and a phase phi drawn uniformly from 0 to 1, clamped to 0
to 65,535. The reliability script draws the noise and the phase with numpy as true
Gaussians and uniforms. The testbench form of the model approximates the Gaussian
by a sum of twelve uniforms and is not used for these figures.

An enroll sums the count differences a - b of 16 measurements per pair, takes the
sign of the sum S as the bit (a random bit when S is 0) and assigns the class with
the exact rule |S| x 2^16 >= T x 2^e. A reconstruct takes one measurement and sets
a bit when a > b. The rest is the SRAM method: a random codeword, a random mask
codeword, the soft decoder with the class weights 0, 1, 3 and 7, and the
comparison of the first 20,000 symbols of 455 devices with c XOR c_m. The script
checks the words and classes of its first device against ``igp_model.ro`` and its
soft decisions against ``igp_model.rm.decode``.

With lambda = sigma_NOISE / sigma_PV, the mean error of one measurement against the
sign of f_a - f_b is arctan(lambda) / pi, which is 0.0120 at lambda = 0.0378 and
0.22 at the stressed lambda = tan(0.22 pi) = 0.8273 (sigma_NOISE = 0.6122 MHz).

``make py-reliability`` measures the four rows below. The requirement is met at
the reset gate, e = 12, with the reset register values. The other rows are figures
and not targets. The P_err column uses the one-sided
95% upper bound of p_s, which is 3/20,000 when no symbol error is seen and
6.3/20,000 after two.

.. list-table::
   :header-rows: 1

   * - lambda
     - e
     - T1, T2, T3
     - Bit error
     - Symbol errors
     - Smallest margin
     - P_err
     - Class-0 bits, mean and largest
   * - 0.0378
     - 12
     - 123, 301, 684
     - 0.0130
     - 0
     - 684
     - 6.5 x 10^-20
     - 39, 64
   * - 0.0378
     - 10
     - 123, 301, 684
     - 0.0214
     - 0
     - 638
     - 6.5 x 10^-20
     - 32, 52
   * - 0.8273
     - 12
     - 123, 301, 684
     - 0.228
     - 2
     - 4
     - 1.2 x 10^-17
     - 38, 61
   * - 0.8273
     - 12
     - 2692, 6572, 14957
     - 0.228
     - 0
     - 54
     - 6.5 x 10^-20
     - 861, 938

The bit error column is the reconstruct error against the enrolled bit, measured
over all bits. It is above arctan(lambda) / pi mostly because the count is
quantized, and at e = 10 the quantization is as large as the noise itself (0.36 counts of noise
against a quantization spread of up to 0.5 counts). The thresholds do not account
for it.

At the stressed lambda the reset thresholds put 96% of the bits in class 3, so the
decoder works nearly on hard decisions, and two symbols of 20,000 were wrong. The
thresholds recomputed for sigma_NOISE = 0.6122 MHz restore the soft information,
but every one of the 455 enrolls then has more class-0 bits than the reset
``RO_CTRL.class0_max`` of 563 and fails with ``ERR_HEALTH``. An array this noisy
needs a larger class-0 limit as well as its own thresholds.

The script fails when P_err at lambda = 0.0378 and e = 12 is above 10^-9, or when
any count window, word test or class-0 limit fails on one of its good devices at
that point.

Health test thresholds
----------------------

A readout fails the bias test when its number of ones is outside ``HEALTH_HW``
(2516 to 3116 after reset) and the stuck-word test when more than
``HEALTH_STUCK`` (1 after reset) of its words are stuck. A false alarm on a good
SRAM ends an enroll or reconstruct with ``ERR_HEALTH``, so its rate per readout
must stay below 10^-9.

Over devices and readouts of an unbiased array, every bit is one with probability
0.5 independently of the others, so the number of ones is binomial with mean 2,816
and standard deviation sqrt(5632)/2 = 37.52. The reset limits sit 300 ones from the
mean, at 8.0 standard deviations. With the normal approximation and a continuity
correction the bias false alarm is 1.2 x 10^-15 per readout.

A word is all zeros, all ones or equal to the word before it with probability
2^-32 each, so a readout has 1.2 x 10^-7 stuck words on average. Two stuck words
fix at least 64 bits, so the union bound over the C(176, 2) word pairs and the
nine pairs of conditions gives at most 7.5 x 10^-15 for more than one stuck word.

The total false-alarm rate of the reset values is 8.7 x 10^-15 per readout, which
meets 10^-9. ``make py-reliability`` prints this figure too, fails if it is above
10^-9, and counts the health failures of its own 7,735 model readouts at each error
rate (none were seen). A biased array (mu other than 0) moves the mean of the
count and needs its own check.

For the RO array the same figures hold over devices, since the sign of f_a - f_b is
equally likely either way. Within one device the words hardly change between
readouts, so a device that fails the bias or stuck-word test fails every command,
and 8.7 x 10^-15 is a rate per device rather than per readout. The reset count
window (80 to 640 MHz) lies more than 160 sigma_PV from the device mean, and the
class-0 count of a good device (largest 64 in the runs above) is far below 563.
None of the RO health tests failed on the model devices at lambda = 0.0378.
