.. ===========================================================================
.. asrc.rst : sample-rate converter rules (unit not yet built)
.. ===========================================================================

Sample-Rate Converter
=====================

The converter (``rdn_asrc``, register window 9) is not part of the design
yet. Its window answers every access with an error. The rules below bind the
design when it is built, because verification plans around them.

Filter form
-----------

Each channel interpolates with a degree-five Farrow structure for
output/input ratios of one and above, and with the transposed Farrow form
for ratios below one, so that the cutoff follows the output rate. The form
is chosen only while the channel is muted for acquisition. Once the channel
is locked, its form is kept while the ratio estimate stays inside a band of
plus or minus 0.5 % around one, which covers the clock tolerance of two
nominally equal crystals. An estimate that leaves the band is handled as a
rate change: the channel ramps to mute, re-acquires, chooses its form and
ramps back up. A ratio that drifts through one therefore never switches the
form of a playing channel, because the transposed form holds partial sums
from earlier inputs and would start empty.

Targets
-------

The converter is measured on its own testbench, because the subsystem runs
too slowly for the thousands of samples a measurement needs.

==============================================  ==========================
Figure                                          Requirement
==============================================  ==========================
THD+N, 1 kHz at -1 dBFS, 44.1 to 48 kHz,        below -115 dB
20 Hz to 20 kHz
Relock after a source-rate change               within 4,096 output
                                                samples
MAC lane load, 16 channels at 96 kHz            at most half of two lanes
==============================================  ==========================
