Tracking (not built yet)
========================

The tracker, ``xt_trk``, is not part of this release. The rules below are
fixed now because the acquisition side and the tests depend on them, and
they will be specified in full with the unit.

Input pulse and fractional code phase
-------------------------------------

The sample stream is assumed to be band-limited by the receiver front end,
so a code delay of a fraction of a sample changes the samples. With
rectangular chips sampled at an integer number of samples per chip, delays
within one sample interval give identical samples, and no correlator can
resolve 1/256 chip. The testbench's signal generator therefore filters the
chips before sampling (integrate-and-dump over the sample interval, which is
the front end's anti-alias filter at its simplest).

The tracker's replica follows the 32-bit code-phase fraction: a sample that
straddles a chip edge is weighted by the fraction of the sample interval on
each side of the edge, so early, prompt and late sums move with the
fraction. The discriminator is corrected for that pulse shape. Tests use
fractional delays at zero code Doppler for every ``K``.

Handoff pass over the stored capture
------------------------------------

At handoff the tracker runs its loops over the stored capture before it
joins the live stream. That pass has its own code generator, carrier NCO
and accumulators, and uses the correlator cycles that live samples of
another link leave free, so a live slot of a tracked link never loses
samples to a handoff, and the capture banks are released after one bounded
pass.
