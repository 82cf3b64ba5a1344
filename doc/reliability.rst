Reliability
===========

The key is reconstructed from one readout by the two-level decoder. Level 1 takes
the RM(1,6) index of every block and decodes RS(47,39) with GMD, and level 2 takes
the sign of each block's correlation at the decoded index and decodes the binary
subcode with GMD. The requirement is a key error rate P_err of at most 10^-9 when
the PUF SRAM has a mean bit error probability p_b of 0.15, and when the
ring-oscillator array has lambda = 0.0378. You measure the error rate of each level
on the model of each source and bound P_err from them.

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

The guide "Igil-PUF transaction-level model" describes the model and its testbench
form.

Level error rates
-----------------

``make py-reliability`` runs ``dv/model/reliability.py``. For each error rate it
enrolls 426 model devices (16 readouts, majority with random tie bits, classes
from the one-counts and a random codeword), takes one more readout of each device
and forms the masked word y = r' XOR h XOR RM(c_m) with a random mask codeword.
Over the first 20,000 blocks it counts two kinds of error against c XOR c_m:

* a level-1 error, a block whose index (the largest |F(u)|, the smallest u on a
  tie) is not its symbol of the level-1 word;
* a level-2 error, a block whose correlation F(a_b) at the right index a_b gives
  the wrong bit (a zero correlation reads as 0).

The script checks its vectorized decisions against ``igp_model.rm.decode`` and
``igp_model.rm.correlate`` on the blocks of the first device. It also runs the
model's whole two-level decoder on the word of every device and counts the words
decoded wrong.

Multistage decoding fails only if level 1 decodes wrongly, or if level 1 is right
and level 2 decodes wrongly, so P_err <= P_1 + P_2. Each term follows from the
block error formula (2.24) of the same dissertation, Section 2.3.2, with n = 47 and
t = 4:

    P_i = sum over j = 5 to 47 of C(47, j) p_i^j (1 - p_i)^(47 - j)

where p_i is the one-sided 95% upper bound of the measured rate of level i. That is
3/20,000 when no error is seen, and the Poisson bound otherwise. P_2 counts
level-2 errors at the right index only, which is the case that level 2 meets when
level 1 is right. Both terms ignore the erasure trials of the GMD decoder, so the
bound is pessimistic.

.. list-table::
   :header-rows: 1

   * - Mean p_b
     - Blocks
     - Level-1 errors
     - Smallest margin
     - Level-2 errors
     - Smallest abs(v_b)
     - P_1
     - P_2
     - P_err
     - Words wrong
     - Measured by
   * - 0.15
     - 20,000
     - 0
     - 2
     - 0
     - 135
     - 1.2 x 10^-13
     - 1.2 x 10^-13
     - 2.3 x 10^-13
     - 0 of 426
     - ``make py-reliability``
   * - 0.22
     - 20,000
     - 334
     - 0
     - 0
     - 52
     - 1.7 x 10^-3
     - 1.2 x 10^-13
     - 1.7 x 10^-3
     - 0 of 426
     - ``make py-reliability``
   * - 0.15
     - 200,000
     - 11
     - 0
     - 0
     - 112
     - 9.6 x 10^-15
     - 1.2 x 10^-18
     - 9.6 x 10^-15
     - 0 of 4,256
     - ``make py-reliability RELIABILITY_BLOCKS=200000``

The requirement is met at 0.15. The script fails when P_err at 0.15 is above 10^-9
in its run.

Level 1 carries the risk. Its smallest margin at 0.15 is 2 of a full scale of 448,
and the longer run sees 11 wrong indices in 200,000 blocks (5.5 x 10^-5), below the
bound that 20,000 blocks can give but not far below it. Level 2 saw no error in
either run, because the two signs at the right index differ in all 64 bits of the
block, where two indices differ in 32. At 0.22 one block in 60 has a wrong index,
and the tail bound is far above 10^-9. The GMD trials still decoded every word at
0.22, since a word carries less than one wrong index on average, but that figure is
not a target.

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
codeword, the class weights 0, 1, 3 and 7, the two error counts over the first
20,000 blocks of 426 devices, and the whole decoder on every word. The script
checks the words and classes of its first device against ``igp_model.ro`` and its
block decisions against ``igp_model.rm``.

With lambda = sigma_NOISE / sigma_PV, the mean error of one measurement against the
sign of f_a - f_b is arctan(lambda) / pi, which is 0.0120 at lambda = 0.0378 and
0.22 at the stressed lambda = tan(0.22 pi) = 0.8273 (sigma_NOISE = 0.6122 MHz).

``make py-reliability`` measures the four rows below. The requirement is met at
the reset gate, e = 12, with the reset register values. The other rows are figures
and not targets. P_err is P_1 + P_2 with the one-sided 95% upper bounds as above.

.. list-table::
   :header-rows: 1

   * - lambda
     - e
     - T1, T2, T3
     - Bit error
     - Level-1 errors
     - Smallest margin
     - Level-2 errors
     - Smallest abs(v_b)
     - P_err
     - Words wrong
     - Class-0 bits, mean and largest
   * - 0.0378
     - 12
     - 123, 301, 684
     - 0.0131
     - 0
     - 306
     - 0
     - 363
     - 2.3 x 10^-13
     - 0 of 426
     - 21, 33
   * - 0.0378
     - 10
     - 123, 301, 684
     - 0.0213
     - 0
     - 252
     - 0
     - 335
     - 2.3 x 10^-13
     - 0 of 426
     - 17, 31
   * - 0.8273
     - 12
     - 123, 301, 684
     - 0.228
     - 376
     - 0
     - 0
     - 56
     - 2.7 x 10^-3
     - 1 of 426
     - 21, 31
   * - 0.8273
     - 12
     - 2692, 6572, 14957
     - 0.228
     - 26
     - 0
     - 0
     - 52
     - 2.8 x 10^-8
     - 0 of 426
     - 460, 510

All four rows are measured by ``make py-reliability``. The bit error column is the
reconstruct error against the enrolled bit, measured over all bits. It is above
arctan(lambda) / pi mostly because the count is quantized, and at e = 10 the
quantization is as large as the noise itself (0.36 counts of noise against a
quantization spread of up to 0.5 counts). The thresholds do not account for it.

At the stressed lambda the reset thresholds put most bits in class 3, so level 1
works nearly on hard decisions and about one block in 50 has a wrong index. The
thresholds recomputed for sigma_NOISE = 0.6122 MHz restore the soft information
and cut the level-1 errors by a factor of 14, but every one of the 426 enrolls then
has more class-0 bits than the reset ``RO_CTRL.class0_max`` of 300 and fails with
``ERR_HEALTH``. An array this noisy needs a larger class-0 limit as well as its
own thresholds.

The script fails when P_err at lambda = 0.0378 and e = 12 is above 10^-9, or when
any count window, word test or class-0 limit fails on one of its good devices at
that point.

Health test thresholds
----------------------

A readout fails the bias test when its number of ones is outside ``HEALTH_HW``
(1284 to 1724 after reset) and the stuck-word test when more than
``HEALTH_STUCK`` (1 after reset) of its 94 words are stuck. A false alarm on a good
SRAM ends an enroll or reconstruct with ``ERR_HEALTH``, so its rate per readout
must stay below 10^-9.

Over devices and readouts of an unbiased array, every bit is one with probability
0.5 independently of the others, so the number of ones is binomial with mean 1,504
and standard deviation sqrt(3008)/2 = 27.42. The reset limits sit 220 ones from the
mean, at 8.0 standard deviations, the spacing that release 1.x used for its 5,632
bits. With the normal approximation and a continuity correction the bias false
alarm is 8.9 x 10^-16 per readout, and the exact binomial tails give
7.9 x 10^-16. Limits 168 ones from the mean (1336 to 1672) would be the narrowest
that still meet 10^-9 (8.0 x 10^-10), but they would leave less room for the tie
bias of an RO array at e = 10 (see the Igil-PUF interface specification, Gate
length).

A word is all zeros, all ones or equal to the word before it with probability
2^-32 each, so a readout has 6.5 x 10^-8 stuck words on average. Two stuck words
fix at least 64 bits, so the union bound over the C(94, 2) word pairs and the nine
pairs of conditions gives at most 2.1 x 10^-15 for more than one stuck word.

The total false-alarm rate of the reset values is 3.0 x 10^-15 per readout, which
meets 10^-9. ``make py-reliability`` prints this figure too, fails if it is above
10^-9, and counts the health failures of its own 7,242 model readouts at each error
rate (none were seen). A biased array (mu other than 0) moves the mean of the
count and needs its own check.

For the RO array the same figures hold over devices, since the sign of f_a - f_b is
equally likely either way. Within one device the words hardly change between
readouts, so a device that fails the bias or stuck-word test fails every command,
and 3.0 x 10^-15 is a rate per device rather than per readout. The reset count
window (80 to 640 MHz) lies more than 160 sigma_PV from the device mean, and the
class-0 count of a good device (largest 33 in the runs above) is far below 300.
None of the RO health tests failed on the model devices at lambda = 0.0378.
