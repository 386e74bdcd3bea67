Burst demodulator and front end
===============================

The burst demodulator (``rdm_ra_dem``) demodulates one detector candidate at
a time. It streams the burst's samples through its front end
(``rdm_ra_front``) at one stored sample a cycle, so a burst of K symbols
takes 4·K cycles of reads, and the rest of the unit keeps up with one symbol
every 4 cycles. The canceller has its own front end instance with the same
behaviour. The exact arithmetic of both is in the specification (Front end,
Burst demodulator).

Front end
---------

The front end is one pipeline without stalls. A request takes one set-up
cycle, in which the phase of the first sample is found with the only
multiply of the request, and then reads 4·K + 32 samples back to back.

==============  =======  ================================================
stage           cycles   work
==============  =======  ================================================
set-up          1        first address, first phase, interpolation weights
read            2        frame store read latency
rotate          18       the mixer's pipelined CORDIC (``rdm_chan_cordic``)
delay line      1        33 rotated samples of 16 bits a rail
pre-add         1        sums of the 16 pairs of equal taps
multiply        1        products by the constant taps
sum             2        groups of four, then the last three sums
interpolate     2        one product a cycle a rail, four summed a symbol
==============  =======  ================================================

We reuse the mixer's rotator rather than a sine table, because it is already
verified and its definition is already in the specification. It has the
CORDIC gain, and we take it out in the interpolation weights at no cost
instead of in a multiplier on every sample. The matched filter needs its
output at every sample, because the cubic interpolator reads four adjacent
outputs for each symbol. The taps are constants, so synthesis builds the
products from adders, and the zero taps cost nothing. All symbols of a
request share the same fraction of a sample, so the four weights are loaded
once per request from a table of 16 rows.

The first symbol leaves 65 cycles after the request is accepted and
``done`` follows the last symbol by one cycle, 4·K + 62 cycles in all.

Demodulator
-----------

The demodulator accepts a command, offers OPEN to the decoder and starts the
front end in the next cycle. For each symbol two 16 × 16 multipliers take
the six products of the differential product and the energy in three
cycles. Each multiplier has two stages, the first factor times the upper and
the lower byte of the second and then their sum, and the two squares are
summed a cycle before they enter the energy. Both were needed because a
16 × 16 multiplier in one cycle missed the clock, and the three-input energy
sum came within 0.4 ns of it. The energy of the first 16 symbols sets the
scale before the first payload symbol arrives, because every sync word is at
least 16 symbols long, with one cycle to spare. Payload products are rounded
by the scale, saturated to 13 bits and limited by the detector's
angle-keeping limiter (``rdm_ddet_limit``), then written into the burst
deinterleaver 10 cycles after their symbol.

The deinterleaver is a 512 × 16 two-port RAM behind ``rdm_ram_2p`` with the
output register, which gives the decoder its data two cycles after the
address. Bursts alternate between the halves. After the last payload word
is written the demodulator offers BLOCK and then CLOSE, and asserts ``done``
in the cycle after CLOSE is taken.

A command takes 4·K + 76 cycles with a decoder that takes every job at once,
588 cycles at the largest burst (K = 128). The budget is
``T_DEM = 8·L_S + 512`` cycles, at least 896 for any admitted configuration.

Timing and area
---------------

We synthesized the demodulator with its front end alone at the slow corner
with the top level's clock and port constraints. The worst path, the energy
sum, has 2.9 ns of slack. The unit takes about 0.54 mm², of which the
deinterleaver macro takes 0.09 mm² and the 4,413 registers 0.22 mm². The
front end holds 3,870 of the registers, mostly in the rotator and filter
pipeline, so the canceller's instance costs nearly as much again.

File lists
----------

``rdm_ra_dem.f`` lists the limiter of the demodulator's detector, because
``rdm_ddet`` is not part of the random-access build. The rotator comes with
the channelizer's file list, which every random-access build includes, so a
lone build of the demodulator or of the canceller must add
``rtl/chan/rdm_chan_cordic.sv``.

Verification
------------

The checker (``rdm_ra_dem_chk``) asserts the command and job handshakes, the
job order and fields, the block shape against the words written, the
alternation of the halves, that no write meets a read of the same word,
that the unit never writes the frame store and the cycle budget with the
decoder's stalls taken out. The front end has a checker of its own
(``rdm_ra_front_chk``), bound to every instance, the canceller's included.
It asserts the request handshake and range, consecutive reads and their
count, the order and spacing of the symbols and the place of ``done``.

The unit has no testbench of its own. It is tested at the top level against
the bit-exact model. Before that, we compared both units bit for bit with a
fixed-point script, in Verilator and in the simulator with the checkers
bound. The demodulator ran 12 bursts and a frame of full-scale noise, with
bursts that start before the frame, reads past its end, K = 128 with
R = 16, a decoder that stalls at random and a reset in mid-burst. The front
end alone ran 40 requests with k0 up to 39, K from 1 to 128, offsets over
the whole 16-bit range and back-to-back requests. Every m_k and every
deinterleaver word matched. The script and its benches are not part of the
repository.
