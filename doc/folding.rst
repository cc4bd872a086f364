Input folding performance
=========================

A job with fold factor ``P`` of 2 or 4 sums ``P`` overlapping windows of
``2N`` samples of each channel in the fused product, so the correlation
peak adds ``P*N*K`` consecutive samples coherently while the noise of the
windows adds in power. This page gives what that buys and what it costs, as
measured on the two models of ``dv/model``: the detection gain and the
implementation loss, the loss against the Doppler step and the Doppler
rate, the code Doppler over the longer capture, the false-alarm rate per
cell, and the limit set by data transitions. Every figure names the command
that measured it. The studies run outside the test suite, and ``make ci``
runs none of them.

All figures are for ``N`` = 4,096, ``K`` = 1, ``F`` = 10, ``REQUANT`` 3,
the exclusion window ``N/64`` and the code of 131,071 chips, with the signal
inside the cell's coverage of ``(F - 2P)*N`` chips at a random segment and
lag. The floating-point model folds the same windows of the unquantized
input. Detection means that the first verified group of the cell gives a
winner within one chip of the code phase at the capture start.

Detection gain and implementation loss
--------------------------------------

The job's Doppler step is ``1/(2*P*N*K)`` cycles per sample, as the
specification requires of a folded job, so the bin edge lies
``1/(4*P*N*K)`` from the bin's carrier. The loss study runs one cell of both
models with the signal at the bin centre and at the bin edge, 1,000 seeded
trials per SNR point in 0.5 dB steps, and finds the SNR per sample at which
Pd reaches 0.9 at ``Nth`` = 2 (``python3 dv/model/fold_study.py loss
--trials 1000``, the last part of ``make loss``):

.. list-table::
   :header-rows: 1

   * - ``P``
     - Bin
     - Bit-exact
     - Floating point
     - Implementation loss (target 0.5 dB)
     - Gain over ``P`` = 1, bit-exact (floating point)
   * - 1
     - centre
     - -15.54 dB
     - -15.61 dB
     - 0.06 dB
     -
   * - 1
     - edge
     - -13.24 dB
     - -13.36 dB
     - 0.12 dB
     -
   * - 2
     - centre
     - -17.61 dB
     - -17.74 dB
     - 0.12 dB
     - 2.07 dB (2.13 dB)
   * - 2
     - edge
     - -16.42 dB
     - -16.47 dB
     - 0.05 dB
     - 3.18 dB (3.11 dB)
   * - 4
     - centre
     - -20.27 dB
     - -20.37 dB
     - 0.11 dB
     - 4.72 dB (4.77 dB)
   * - 4
     - edge
     - -19.40 dB
     - -19.50 dB
     - 0.11 dB
     - 6.16 dB (6.15 dB)

The implementation loss is within the 0.5 dB target at every ``P`` and at
both ends of the bin. At the bin centre folding gains about 2.1 dB at
``P`` = 2 and 4.7 dB at ``P`` = 4, less than the ``10*log10(P)`` of the
peak alone, and the bin edge costs 2.30 dB at ``P`` = 1 against 1.19 dB at
``P`` = 2 and 0.87 dB at ``P`` = 4, so the gain at the edge is larger. The
bin's carrier word is 0 in these runs, so the rotator's table is not part
of the loss. The ``P`` = 1 rows come from other seeds than the release's
loss figure (0.11 dB, first part of ``make loss``).

Doppler step and Doppler rate
-----------------------------

The fused peak of a folded job adds ``P*N*K`` consecutive samples, so a
carrier residual turns ``P`` times as far over it as at ``P`` = 1. The
table gives the loss of the fused peak power, noise-free, on the
floating-point model, as the mean over 16 random code phases, lags and
carrier phases of both channels' largest peaks against the same signal at
no offset (``python3 dv/model/fold_study.py doppler``). The residual is the
signal's offset from the bin's carrier at the middle of the capture, and
the rate is its change in cycles per sample per sample. The drift is the
change of frequency over the whole capture of ``2*(P+1)*N*K`` samples, in
steps of ``1/(2*P*N*K)``.

.. list-table::
   :header-rows: 1

   * - ``P``
     - Step
     - Residual
     - Rate
     - Drift (steps)
     - Peak loss
   * - 1
     - ``1/(2PNK)``
     - centre
     - 0
     - 0.00
     - 0.00 dB
   * - 1
     - ``1/(2PNK)``
     - edge
     - 0
     - 0.00
     - 1.08 dB
   * - 1
     - ``1/(2PNK)``
     - centre
     - 2.5e-10
     - 0.03
     - 0.00 dB
   * - 1
     - ``1/(2PNK)``
     - edge
     - 2.5e-10
     - 0.03
     - 1.08 dB
   * - 1
     - ``1/(2PNK)``
     - centre
     - 1.0e-09
     - 0.13
     - 0.01 dB
   * - 1
     - ``1/(2PNK)``
     - edge
     - 1.0e-09
     - 0.13
     - 1.09 dB
   * - 1
     - ``1/(2PNK)``
     - centre
     - 4.0e-09
     - 0.54
     - 0.16 dB
   * - 1
     - ``1/(2PNK)``
     - edge
     - 4.0e-09
     - 0.54
     - 1.15 dB
   * - 2
     - ``1/(2PNK)``
     - centre
     - 0
     - 0.00
     - 0.00 dB
   * - 2
     - ``1/(2PNK)``
     - edge
     - 0
     - 0.00
     - 0.96 dB
   * - 2
     - ``1/(2NK)``
     - edge
     - 0
     - 0.00
     - 3.95 dB
   * - 2
     - ``1/(2PNK)``
     - centre
     - 2.5e-10
     - 0.10
     - 0.00 dB
   * - 2
     - ``1/(2PNK)``
     - edge
     - 2.5e-10
     - 0.10
     - 0.96 dB
   * - 2
     - ``1/(2PNK)``
     - centre
     - 1.0e-09
     - 0.40
     - 0.05 dB
   * - 2
     - ``1/(2PNK)``
     - edge
     - 1.0e-09
     - 0.40
     - 0.99 dB
   * - 2
     - ``1/(2PNK)``
     - centre
     - 4.0e-09
     - 1.61
     - 0.61 dB
   * - 2
     - ``1/(2PNK)``
     - edge
     - 4.0e-09
     - 1.61
     - 1.35 dB
   * - 4
     - ``1/(2PNK)``
     - centre
     - 0
     - 0.00
     - 0.00 dB
   * - 4
     - ``1/(2PNK)``
     - edge
     - 0
     - 0.00
     - 0.93 dB
   * - 4
     - ``1/(2NK)``
     - edge
     - 0
     - 0.00
     - 19.72 dB
   * - 4
     - ``1/(2PNK)``
     - centre
     - 2.5e-10
     - 0.34
     - 0.03 dB
   * - 4
     - ``1/(2PNK)``
     - edge
     - 2.5e-10
     - 0.34
     - 0.95 dB
   * - 4
     - ``1/(2PNK)``
     - centre
     - 1.0e-09
     - 1.34
     - 0.42 dB
   * - 4
     - ``1/(2PNK)``
     - edge
     - 1.0e-09
     - 1.34
     - 1.20 dB
   * - 4
     - ``1/(2PNK)``
     - centre
     - 4.0e-09
     - 5.37
     - 5.73 dB
   * - 4
     - ``1/(2PNK)``
     - edge
     - 4.0e-09
     - 5.37
     - 4.66 dB

With the step of the rule the bin edge costs the fused peak 0.9 to 1.1 dB
at every ``P``. With the step of ``P`` = 1 the edge costs 3.95 dB at
``P`` = 2 and 19.7 dB at ``P`` = 4, where the residual turns a whole cycle
over the fused span and the peak cancels. The same comparison on the
detection rate (floating-point model, ``Nth`` = 2, 500 trials per point,
``python3 dv/model/fold_study.py doppler --trials 500``) puts Pd 0.9 at the
bin edge at -16.47 dB (``P`` = 2) and -19.30 dB (``P`` = 4) with the step
of the rule, and at -13.23 dB at ``P`` = 2 with the step of ``P`` = 1,
which is no better than ``P`` = 1 at its own bin edge (-13.36 dB, above).
At ``P`` = 4 with the step of ``P`` = 1 no trial detected at the bin edge
from -23 to -13 dB. A Doppler rate of ``1e-9`` cycles per sample per
sample adds at most 0.42 dB (``P`` = 4, bin centre) to the loss of the same
residual without it. At ``4e-9`` the frequency moves by 5.4 steps over a
capture at ``P`` = 4 and the peak loses 4.7 to 5.7 dB, against 0.6 to
1.4 dB at ``P`` = 2, so a signal whose frequency changes that fast over one
capture needs a smaller ``P``.

Code Doppler
------------

The fractional Doppler ``epsilon`` moves the code against the sample grid by
``epsilon`` samples per sample, so over the ``(P+1)*N*K`` samples of one
channel it moves by ``(P+1)*N*K*epsilon`` samples, and channel 2, which
starts ``(P+1)*N*K`` samples after channel 1, sees its peaks that far from
channel 1's. At ``|epsilon|`` = ``2^-12`` that is 2, 3 and 5 samples at
``N*K`` = 4,096 and ``P`` = 1, 2 and 4, and at the largest ``N*K`` of each
``P`` (16,384, 8,192 and 4,096) 8, 6 and 5 samples. Within the fused span
of ``P*N*K`` samples the windows also see the code at different lags, so
the fold smears the peak over ``P*N*K*epsilon`` samples. Code-Doppler
compensation removes both effects. Without it, the floating-point model at
``epsilon`` = ``2^-12`` gives (``python3 dv/model/fold_study.py
codedoppler --trials 500``, noise-free figures over 16 draws, detection
counted when the winner lies within a chip of the code phase anywhere over
the capture):

.. list-table::
   :header-rows: 1

   * - ``P``
     - Code moves over a channel
     - Fused peak loss, noise-free
     - Channels' strongest peaks apart
     - Noise-free cell, ``Nth`` = 2
     - Pd at ``Nth`` = 2, without and with ``epsilon``
   * - 1
     - 2 samples
     - 2.30 dB
     - 2 chips
     - detected
     - 0.930 and 0.258 at -15.5 dB, 1.000 and 0.714 at -12.5 dB
   * - 2
     - 3 samples
     - 5.87 dB
     - 3 chips
     - no candidate
     - 0.906 and 0.004 at -17.5 dB, 1.000 and 0.024 at -14.5 dB
   * - 4
     - 5 samples
     - 11.21 dB
     - 6 chips
     - no candidate
     - 0.918 and 0.000 at -20.0 dB, 1.000 and 0.000 at -17.0 dB

The channels' peaks then lie more than one chip apart, and at ``P`` above 1
a channel's own two peaks count once, so ``Nth`` = 2 finds no candidate at
the stated limit of ``epsilon`` without compensation. At ``Nth`` = 1 the
noise-free cell is still detected at every ``P``. At ``P`` = 1 the
agreement of a channel's own two peaks still makes candidates.

False alarms
------------

On noise alone the windows of a channel overlap by ``N``, so lags ``d`` and
``d + N`` of one channel share ``P - 1`` blocks through the same replica
chips, and a channel's two kept peaks often lie exactly ``N`` apart. The
false-alarm study runs one noise-only cell per capture on the bit-exact
model (a random replica base and a random bin word) and counts the cells
that are candidates, that is, that hold a verified group before the
time-domain check. It reads each cell at ``JOB_PEAK_THR`` 0 and at peak to
mean ratios of 10, 12 and 16, and gives each rate with its 95 % Wilson
interval, 2,000 cells at each ``P`` (``python3 dv/model/fold_study.py
falsealarm --trials 2000``). The last column counts the same cells with a
channel's two peaks ``N`` apart as two members, as at ``P`` = 1. A
channel's two peaks lay ``N`` apart (within one position) in 0.07 % of the
channel frames at ``P`` = 1, 0.88 % at ``P`` = 2 and 6.80 % at ``P`` = 4.

.. list-table::
   :header-rows: 1

   * - ``P``
     - ``Nth``
     - ``JOB_PEAK_THR``
     - Candidates per cell
     - 95 % interval
     - Peaks ``N`` apart as two members
   * - 1
     - 1
     - ``0x0A00``
     - 52.85 %
     - 50.66 to 55.03 %
     - 52.85 %
   * - 1
     - 1
     - ``0x0C00``
     - 9.35 %
     - 8.15 to 10.71 %
     - 9.35 %
   * - 1
     - 1
     - ``0x1000``
     - 0.20 %
     - 0.08 to 0.51 %
     - 0.20 %
   * - 1
     - 2
     - ``0x0000``
     - 0.55 %
     - 0.31 to 0.98 %
     - 0.55 %
   * - 1
     - 2
     - ``0x0A00``
     - 0.05 %
     - 0.01 to 0.28 %
     - 0.05 %
   * - 1
     - 2
     - ``0x0C00``
     - 0.00 %
     - 0.00 to 0.19 %
     - 0.00 %
   * - 1
     - 2
     - ``0x1000``
     - 0.00 %
     - 0.00 to 0.19 %
     - 0.00 %
   * - 2
     - 1
     - ``0x0A00``
     - 50.70 %
     - 48.51 to 52.89 %
     - 50.70 %
   * - 2
     - 1
     - ``0x0C00``
     - 8.95 %
     - 7.78 to 10.28 %
     - 8.95 %
   * - 2
     - 1
     - ``0x1000``
     - 0.20 %
     - 0.08 to 0.51 %
     - 0.20 %
   * - 2
     - 2
     - ``0x0000``
     - 0.15 %
     - 0.05 to 0.44 %
     - 1.90 %
   * - 2
     - 2
     - ``0x0A00``
     - 0.00 %
     - 0.00 to 0.19 %
     - 0.20 %
   * - 2
     - 2
     - ``0x0C00``
     - 0.00 %
     - 0.00 to 0.19 %
     - 0.00 %
   * - 2
     - 2
     - ``0x1000``
     - 0.00 %
     - 0.00 to 0.19 %
     - 0.00 %
   * - 4
     - 1
     - ``0x0A00``
     - 51.00 %
     - 48.81 to 53.19 %
     - 51.00 %
   * - 4
     - 1
     - ``0x0C00``
     - 9.20 %
     - 8.01 to 10.55 %
     - 9.20 %
   * - 4
     - 1
     - ``0x1000``
     - 0.10 %
     - 0.03 to 0.36 %
     - 0.10 %
   * - 4
     - 2
     - ``0x0000``
     - 0.20 %
     - 0.08 to 0.51 %
     - 13.15 %
   * - 4
     - 2
     - ``0x0A00``
     - 0.00 %
     - 0.00 to 0.19 %
     - 3.15 %
   * - 4
     - 2
     - ``0x0C00``
     - 0.00 %
     - 0.00 to 0.19 %
     - 0.25 %
   * - 4
     - 2
     - ``0x1000``
     - 0.00 %
     - 0.00 to 0.19 %
     - 0.00 %

With the member rule, ``Nth`` = 2 at ``JOB_PEAK_THR`` 0 gives 0.15 % at
``P`` = 2 and 0.20 % at ``P`` = 4, against 0.55 % at ``P`` = 1, where
without it the rate would be 1.90 % and 13.15 %. At ``Nth`` = 1 the rate is
set by the threshold alone and is the same at every ``P`` within its
interval. A rate of 0.00 % means none in 2,000 cells, which bounds it below
0.19 % at 95 %. The time-domain check with ``JOB_CONF_THR`` follows every
candidate and is not part of these rates.

The same command with ``--spec doc/folding.rst`` reads this table and
checks each figure against the 99 % Wilson interval of its own run, and it
fails on a figure outside it or missing. A run with other seeds
(``--first-seed 500000``, 2,000 cells at each ``P``) agreed with every
figure. With 2,000 cells the check can only tell a figure of 0 from one of
about 0.3 % or more.

Data transitions
----------------

Folding at ``P`` above 1 is specified for spans of ``2*(P+1)*N*K`` samples
without a data transition, which holds for a pilot or for data removed
before the block. A sign
change between the stretches that two windows add cancels part of the fold.
The worst case of the design review was run on the floating-point model at
``P`` = 2: code lag ``d`` = ``N/2`` (2,048), sign change at channel 1
sample ``N + d`` (6,144), and the same at ``P`` = 1 and 4 for comparison
(``python3 dv/model/fold_study.py transition --trials 500``). The magnitudes
are relative to channel 1's fused peak without the transition, and Pd is
at ``Nth`` = 2 with the lag fixed at ``N/2``.

.. list-table::
   :header-rows: 1

   * - ``P``
     - Channel 1 at ``d``
     - Channel 1 at ``d + N``
     - Channel 2 at ``d``
     - Noise-free cell, ``Nth`` = 2 (``Nth`` = 1)
     - Pd at ``Nth`` = 2, without and with the transition
   * - 1
     - 1.000
     - 0.017
     - 1.070
     - detected (detected)
     - 0.914 and 0.772 at -15.5 dB, 1.000 and 1.000 at -12.5 dB
   * - 2
     - 0.006
     - 0.055
     - 1.037
     - no candidate (detected)
     - 0.900 and 0.004 at -17.5 dB, 1.000 and 0.004 at -14.5 dB
   * - 4
     - 0.511
     - 0.526
     - 1.001
     - detected (detected)
     - 0.922 and 0.260 at -20.0 dB, 1.000 and 0.730 at -17.0 dB

At ``P`` = 2 channel 1 shows no peak, as the stated outcome says: the cell
is missed in channel 1, and with ``Nth`` = 2, which needs both channels at
``P`` above 1, the cell is not a candidate at any SNR. Channel 2 is
untouched, so ``Nth`` = 1 still detects it. At ``P`` = 1 the same
transition falls outside the stretch that the peak at ``d`` adds, and the
cell is detected. At ``P`` = 4 this position halves channel 1's peaks, and
its own worst position was not run.
