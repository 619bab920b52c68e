FFT engine
==========

The FFT engine ``hwk_fft_top`` computes 2048-point forward and inverse
transforms of 16-bit complex data at four samples per clock. It follows the
pipelined split-radix processor of the thesis *A Pipelined Split-Radix
IFFT/FFT Processor for OFDM* (Section 2.4 for the split-radix decomposition
and Section 3.3 for per-stage scaling chosen by error vector magnitude),
carried from 64 to 2048 points. The engine uses the radix-2^2 form of that
decomposition, in which every odd stage needs only the trivial factor -j and
every even stage needs a general twiddle, so general multipliers sit on every
second stage only.

A frame is fed in 512 consecutive cycles and leaves, in natural order, exactly
four frame times (2048 cycles) after it entered. Frames follow each other
with no gap, and each frame carries its own direction, so forward and inverse
frames may alternate frame by frame. The engine accepts no backpressure.

Ports
-----

Types are defined in ``hwk_pkg``. A word (``fft_word_t``) holds four complex
samples, lane 0 in the low bits. Each complex sample (``fft_cplx_t``) holds a
16-bit two's complement real part in its upper half and imaginary part in its
lower half.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - core clock, asynchronous active-low reset
   * - ``sched_fwd_i``, ``sched_inv_i``
     - in
     - ``fft_sched_t``
     - stage shift schedules, bit s-1 for stage s
   * - ``in_valid_i``
     - in
     - logic
     - input word valid
   * - ``in_meta_i``
     - in
     - ``fft_meta_t``
     - direction and tag of the frame, sampled with its first word
   * - ``in_data_i``
     - in
     - ``fft_word_t``
     - samples 4w to 4w+3 of the frame in its word w
   * - ``out_valid_o``
     - out
     - logic
     - output word valid
   * - ``out_first_o``
     - out
     - logic
     - marks word 0 of an output frame
   * - ``out_meta_o``
     - out
     - ``fft_meta_t``
     - the frame's direction and tag, held for the whole frame
   * - ``out_exp_o``
     - out
     - ``fft_exp_t``
     - block exponent of the frame, held for the whole frame
   * - ``out_sat_o``
     - out
     - logic
     - the frame clipped somewhere, held for the whole frame
   * - ``out_data_o``
     - out
     - ``fft_word_t``
     - bins 4w to 4w+3 in output word w

Input contract
--------------

A frame starts with the first valid word after reset or after the previous
frame's last word. Its 512 words must arrive in 512 consecutive cycles, with
``in_valid_i`` held high. Between frames the input may idle for any number of
cycles. ``in_meta_i`` and both schedules are sampled with word 0 of a frame,
so a schedule change takes effect at the next frame boundary. A frame that is
cut short breaks the contract and is flagged by an assertion. It is not
detected in the netlist.

If word 0 of a frame enters in cycle t, word w of the transformed frame leaves
in cycle t + 2048 + w with ``out_valid_o`` high. The output is idle exactly
when the input was idle 2048 cycles earlier.

Arithmetic
----------

Every quantity is an integer, a multiple of 1/2 between the two stages of a
pair, a multiple of 1/4 inside stages 2, 4, 6 and 8 up to their twiddles, or
a multiple of 1/4 between stages 10 and 11. The engine is defined by
the following steps, in this order, so that a reference model reproduces
every output bit. x[n], n = 0 to 2047, is the input frame. sat16(v) clips v
to -32768 to 32767, sat17(v) clips v to -32768 to 32767.5 and sat18(v) clips
v to -32768 to 32767.75. Each of them sets the frame's saturation flag if it
changed v. rne(v) is the integer nearest to v, and the even one of the two
when v lies exactly halfway between them.

Normalization
~~~~~~~~~~~~~

For a 16-bit value v, clrsb(v) is the number of bits below the sign bit,
counted from the top, that equal the sign bit (0 to 15; clrsb(0) = clrsb(-1)
= 15). The frame's normalization is

    m = min over n of min(clrsb(Re x[n]), clrsb(Im x[n]))

and every component is shifted left by m before the first stage. No value
changes its sign or clips, and the frame's largest component lies in
2^14 to 2^15 - 1 (or -2^15 to -2^14 - 1) unless the frame is all zero or
all -1.

Stages
~~~~~~

The transform is decimation in frequency with eleven radix-2 stages, s = 1 to
11, working in place on an array a[0..2047]. Stage s pairs elements at a
distance h = 2048 / 2^s. For every p with bit log2(h) clear, it forms

    u = a[p] + a[p+h]
    v = a[p] - a[p+h]

on the real and imaginary parts separately. k_s is bit s-1 of the frame's
schedule (``sched_fwd_i`` for a forward frame, ``sched_inv_i`` for an inverse
frame). Stages 1, 3, 5, 7 and 9 keep one fraction bit and do not round:

    a[p]   = sat17(u / 2^k_s)
    a[p+h] = sat17(v / 2^k_s)

Stage 10 keeps two fraction bits and does not round either, because its
inputs are multiples of 1/2:

    a[p]   = sat18(u / 2^k_s)
    a[p+h] = sat18(v / 2^k_s)

Stages 2, 4, 6 and 8 keep two fraction bits until their twiddles:

    a[p]   = sat18(u / 2^k_s)
    a[p+h] = sat18(v / 2^k_s)

An element that meets a general twiddle of its stage is rounded once, by the
product given below. Every other element of these stages is rounded to an
integer, a = sat16(rne(a)), before its -j rotation if it has one. Stage 11
rounds to integers:

    a[p]   = sat16(rne(u / 2^k_s))
    a[p+h] = sat16(rne(v / 2^k_s))

The stage's twiddles, given below, then multiply the elements named there,
which can be on either side of a pair.

Stages come in pairs. For pair j = 0 to 4, stages 2j+1 and 2j+2 work on
blocks of L = 2048 / 4^j elements. Within a block, an element's offset is
written n1·L/2 + n2·L/4 + n3 with n1 and n2 in {0, 1} and 0 <= n3 < L/4.

- After stage 2j+1 the elements with n1 = 1 and n2 = 1 are multiplied by -j
  (forward) or +j (inverse). This is exact: -j·(r + ji) = i - jr, and the
  negated component goes through sat17.
- After stage 2j+2 the element with offset k1·L/2 + k2·L/4 + n3 is
  multiplied by W_L^e with e = n3·(k1 + 2·k2), as defined below.

Stage 11 has no twiddle. The output bin X[k] is then a[bitrev11(k)], where
bitrev11 reverses the eleven bits of k.

Twiddles
~~~~~~~~

W_L^e is exp(-j·2πe/L) for a forward frame and its conjugate for an inverse
frame. Its quantized value is the pair

    c = rne(32768·cos(2πe/L)),  s = rne(32768·sin(2πe/L))

each limited to -32767 to 32767 (no value is a tie). The forward twiddle is
c - js and the inverse twiddle is c + js. The limit applies where the
exponent on the 2048-point circle, e·4^j, lies one step from a multiple of
512, and there it gives a magnitude of 32767 instead of 32768. Two
exponents are exact and use no multiplier. For e = 0 the element is
unchanged. For e = L/4 the element is multiplied by -j (forward) or +j
(inverse), with the negated component through sat16 (sat18 in stage 10).
Every other exponent multiplies a = ar + j·ai by w = wr + j·wi as

    re = sat16(rne((ar·wr - ai·wi) / 2^15))
    im = sat16(rne((ar·wi + ai·wr) / 2^15))

with the products and sums formed exactly from the two fraction bits of ar
and ai. Stage 10 keeps two fraction bits
of the product instead:

    re = sat18(rne((ar·wr - ai·wi) / 2^13) / 4)
    im = sat18(rne((ar·wi + ai·wr) / 2^13) / 4)

In pair 4 (L = 8) the only
exponents that reach the multiplier are 1 and 3, whose twiddles are
±23170 - j·23170, so that stage multiplies by one constant.

Block exponent
~~~~~~~~~~~~~~

The block exponent of a frame is

    E = (k_1 + k_2 + ... + k_11) - m

in the range -15 to 11. The exact transform of the input frame, scaled as
sum over n of x[n]·exp(∓j·2πnk/2048), is approximately 2^E times the output.

Error budget
------------

The output error of a frame is the sum of what every rounding, every clip
and the twiddle quantization add, each carried to the output by the exact
stages that follow it. The split below comes from a bit-accurate NumPy
implementation of this document (``dv/unit/fft/fft_budget.py``), which
reproduces the engine's outputs, exponents and saturation flags bit for bit.
Its ``--check`` option compares frames that ``tb_fft`` writes with
``+dump=<file>``.

A rounding that drops one uniformly distributed bit adds 1/8 to the mean
square of a component. In stage s with every stage shifted, the later stages
carry this to the output with a gain of 2^(s-11), so stage s adds 2^(s-2)
squared output units against a signal of A^2, where A is the tone's
amplitude after normalization (about 29,500). Dropping two bits with ties to
even adds 3/32, dropping three adds 11/128, and a product rounding adds 1/12
to each multiplied component.

The table splits the error of the off-bin tone (bin 137.37, forward, 0 dB,
schedule ``11111111111``) in dB of the signal power for four arithmetics.
Half up rounds half up in butterflies and products, takes twiddles of
round(32767·cos) and round(32767·sin), and keeps no fraction bit. One
fraction bit is the specified arithmetic without the two fraction bits from
stage 10 to stage 11 and inside stages 2, 4, 6 and 8. Stage 11 bits adds the
two fraction bits from stage 10 to stage 11. Specified is the arithmetic
above. The inverse direction and the -12 and -24 dB frames give totals
within 0.3 dB of these.
In the weaker frames the normalization leaves stages 1 to 4 fewer bits to
drop.

.. list-table:: Error budget of the off-bin tone
   :header-rows: 1

   * - Source
     - Half up, theory
     - Half up
     - One fraction bit
     - Stage 11 bits, theory
     - Stage 11 bits
     - Specified
   * - Stage 1
     - -92.44
     - -92.40
     - none
     - none
     - none
     - none
   * - Stage 2
     - -89.43
     - -89.34
     - -90.60
     - -90.68
     - -90.60
     - -96.71
   * - Stage 3
     - -86.42
     - -86.50
     - none
     - none
     - none
     - none
   * - Stage 4
     - -83.41
     - -83.35
     - -84.67
     - -84.66
     - -84.67
     - -90.50
   * - Stage 5
     - -80.40
     - -80.30
     - none
     - none
     - none
     - none
   * - Stage 6
     - -77.39
     - -77.39
     - -78.50
     - -78.64
     - -78.50
     - -84.06
   * - Stage 7
     - -74.38
     - -74.33
     - none
     - none
     - none
     - none
   * - Stage 8
     - -71.37
     - -71.37
     - -72.63
     - -72.62
     - -72.63
     - -76.86
   * - Stage 9
     - -68.36
     - -68.29
     - none
     - none
     - none
     - none
   * - Stage 10
     - -65.35
     - -65.47
     - -66.55
     - none
     - none
     - none
   * - Stage 11
     - -62.34
     - -62.31
     - -62.38
     - -63.97
     - -63.94
     - -63.93
   * - Stages, powers added
     - -59.33
     - -59.34
     - -60.59
     - -63.25
     - -63.22
     - -63.66
   * - Stages, errors added
     -
     - -56.44
     - -60.54
     -
     - -63.11
     - -63.69
   * - Products, stages 2 to 10
     - -70.43
     - -70.28
     - -70.40
     - -73.46
     - -73.47
     - -73.44
   * - Twiddle quantization
     -
     - -81.61
     - -93.75
     -
     - -93.75
     - -93.75
   * - Engine
     - -59.01
     - -56.30
     - -60.09
     - -62.86
     - -62.69
     - -63.25

Each stage adds what theory gives, within 0.2 dB, and the products and
twiddles are below the stages. With round half up every rounded component
moves by +1/4 on average. These offsets reach the same output bins from every
stage and add in amplitude, so the eleven stages together give -56.4 dB
instead of the -59.3 dB of their powers. Rounding to even removes the
offsets, and the fraction bit kept inside each radix-2^2 element removes the
rounding of stages 1, 3, 5, 7 and 9. That arithmetic reaches its theoretical
floor of -60.15 dB, in which stage 11 (-62.34 dB) and stage 10 (-66.6 dB)
dominate. The two fraction bits from stage 10 to stage 11 remove the rounding
of stage 10, reduce its W_8 products by 12 dB and leave stage 11 to drop
three bits (-63.97 dB). That is within 0.2 dB of the -64.1 dB of a 16-bit
output rounded once. The two fraction bits that stages 2, 4, 6 and 8 keep
from their butterflies into their multipliers remove the butterfly rounding
of every element with a general twiddle, so those butterflies add 4 to 7 dB
less, and the sources other than stage 11 lie about 10 dB below it.

Arithmetic variants
~~~~~~~~~~~~~~~~~~~

Each variant changes only the named items of the half-up arithmetic. The
off-bin and on-bin tones use the schedule ``11111111111`` and the other
classes the reset schedules (noise with the forward reset schedule in both
directions). Each entry is the worst over the 0, -12 and -24 dB frames and
both directions, in dB. No frame clips in any variant.

.. list-table:: EVM of the arithmetic variants
   :header-rows: 1

   * - Variant
     - Off-bin tone
     - On-bin tone
     - Noise
     - Snapshot
     - Product
   * - Half up (before)
     - -56.06
     - -62.46
     - -70.22
     - -67.77
     - -64.23
   * - Ties to even in butterflies and products
     - -59.20
     - -71.35
     - -71.87
     - -69.37
     - -67.08
   * - Twiddles rounded from 32768
     - -56.07
     - -62.47
     - -70.41
     - -68.04
     - -64.41
   * - Fraction bit inside each element
     - -59.02
     - -66.12
     - -70.94
     - -68.11
     - -65.83
   * - Fraction bit and ties to even
     - -60.01
     - -71.48
     - -72.27
     - -69.37
     - -67.44
   * - All three (one fraction bit)
     - -60.09
     - -73.05
     - -72.90
     - -69.37
     - -67.72
   * - All three and two fraction bits into stage 11
     - -62.69
     - -73.00
     - -73.27
     - -70.00
     - -69.45
   * - Also two fraction bits into the products of stages 2 to 8 (specified)
     - -63.17
     - -73.19
     - -75.80
     - -71.94
     - -70.55

The specified arithmetic gives -63.25, -63.24 and -63.42 dB for the forward
off-bin tone at 0, -12 and -24 dB, and -63.17, -63.25 and -63.25 dB for the
inverse.

Off-bin tones
~~~~~~~~~~~~~

The error of an off-bin tone depends on its bin and phase, because the
rounding errors of a tone are not white. The tone set contains 40 tones at
each level, with bins drawn uniformly from 10 to 1000 and uniform phases, and
every tone is transformed in both directions (240 frames). The set is written
by ``dv/tests/cases/gen_fft_frames.py`` into ``fft_tone_spread.txt`` with its
double-precision forward spectrum, and the inverse spectrum is that of bin
(2048 - k) mod 2048. The ``fft/evm_tone_spread`` run of ``make test`` fails
if any frame exceeds -60 dB. The ``fft/evm_tone_tuned`` run holds one tone to
the same bound at the three levels in both directions
(``fft_tone_tuned_fwd.txt``, bin 722.0124, phase 1.5318 rad), the tone
closest to the bound that a phase search near a bin found for the arithmetic
with two fraction bits into stage 11 alone. It gave -59.95 dB there and gives
-60.18 dB with the specified arithmetic.

The hardest tones lie a few hundredths of a bin from a bin. Away from its
peak, every bin of such a tone holds nearly the same leakage component, of
magnitude πδA/2048 in output units for an offset of δ bins. When that
component lies near half an output step, most bins round the same way, and
so do the errors that earlier stages leave in element 0 of every block.
Rounding the exact transform once to 16 bits already gives such a tone a
larger error than a tone elsewhere, so no arithmetic inside the engine can
give it the margin of a typical tone.

.. list-table:: EVM of the off-bin tone set (dB)
   :header-rows: 1

   * - Arithmetic
     - Direction
     - 0 dB worst
     - 0 dB mean
     - -12 dB worst
     - -12 dB mean
     - -24 dB worst
     - -24 dB mean
   * - One fraction bit
     - forward
     - -59.80
     - -60.22
     - -59.20
     - -60.22
     - -59.73
     - -60.45
   * - One fraction bit
     - inverse
     - -59.10
     - -60.21
     - -59.48
     - -60.24
     - -59.41
     - -60.40
   * - Stage 11 bits
     - forward
     - -62.67
     - -62.84
     - -61.46
     - -62.79
     - -62.16
     - -62.97
   * - Stage 11 bits
     - inverse
     - -62.61
     - -62.82
     - -61.43
     - -62.79
     - -62.21
     - -62.98
   * - Specified
     - forward
     - -63.12
     - -63.23
     - -61.62
     - -63.19
     - -62.63
     - -63.39
   * - Specified
     - inverse
     - -63.07
     - -63.23
     - -61.64
     - -63.19
     - -62.54
     - -63.38

With one fraction bit, 24 of the 240 frames exceed -60 dB. The mean is the
power mean over the 40 tones. ``fft_budget.py --spread`` gives the same
figures.

``fft_budget.py --wide`` draws 1000 tones at each level across the band
(bins 1 to 2047) and 1000 within 0.1 bin of a bin, and scans 1024 phases of
two tones near a bin at 0 dB. The table gives the worst of each set over both
directions. No tone of either arithmetic exceeds -60 dB and none clips.

.. list-table:: Worst EVM of the wide tone sets (dB)
   :header-rows: 1

   * - Set
     - Stage 11 bits
     - Specified
   * - 0 dB, band
     - -60.83
     - -60.98
   * - 0 dB, near a bin
     - -60.62
     - -60.74
   * - -12 dB, band
     - -61.23
     - -61.42
   * - -12 dB, near a bin
     - -60.96
     - -61.10
   * - -24 dB, band
     - -61.42
     - -61.64
   * - -24 dB, near a bin
     - -61.15
     - -61.39
   * - bin 722.0124, 1024 phases
     - -60.35
     - -60.56
   * - bin 1870.0325, 1024 phases
     - -60.49
     - -60.64

Scaling method
--------------

Reset schedules are chosen by the thesis's method: candidate schedules are
run through the bit-accurate model of this document, their outputs are scaled
by 2^E and compared with a double-precision transform, and the schedule with
the lowest worst-case error vector magnitude over the input classes is kept.
The error vector magnitude is::

    EVM = 10·log10( sum |2^E·X[k] - Y[k]|^2 / sum |Y[k]|^2 )

over all bins of all frames of a class, where Y is the double-precision
transform of the same integer input.

Structure
---------

The engine is a feedforward pipeline of four paths. A frame passes, in order,
through the input port register, the input buffer, a pad line, the eleven
stages, the reorder buffer and the output register. Every block runs on every
cycle whether or not it holds a frame, and each block carries the position of
the frame it holds as a word index, a start marker and a small record (frame
id, direction and the frame's schedule). No block stalls.

.. list-table::
   :header-rows: 1

   * - Block
     - Module
     - Latency (cycles)
   * - Input port register
     - ``hwk_fft_input``
     - 1
   * - Input buffer
     - ``hwk_fft_inbuf``
     - 515
   * - Pad line
     - ``hwk_fft_delay`` and a register
     - 103
   * - Input registers of the four pairs and the output part
     - ``hwk_fft_pair``, ``hwk_fft_output``
     - 5
   * - Stage 1
     - ``hwk_fft_stage_odd``
     - 2
   * - Stages 3, 5, 7 and 9
     - ``hwk_fft_stage_odd``
     - D + 2
   * - Stages 2, 4, 6 and 8
     - ``hwk_fft_stage_even``
     - 2D + 10
   * - Stage 10
     - ``hwk_fft_stage_c8``
     - 7
   * - Stage 11
     - ``hwk_fft_stage_last``
     - 2
   * - Reorder buffer
     - ``hwk_fft_reorder``
     - 514
   * - Output register
     - ``hwk_fft_output``
     - 1

D is the commutator delay of a stage, 2^(10-s) words for stage s from 2 to 9
and one word for stage 11. An even stage holds its data for a second D words
(see "Twiddles" below). The pad line takes whatever the other blocks leave of
the 2048 cycles.

Lane order
~~~~~~~~~~

Sample n has index bits b10 to b0. The input buffer writes word w with lanes
(b1, b0) as it arrives. Once the whole frame is in, and its normalization m is
known, it reads the frame out with lane bits (b1, b10) and word index
(b9..b2, b0), shifting every component left by m. Stage 1 therefore pairs
lanes 0 with 1 and 2 with 3 inside the word.

Stages 2 to 9 each start with a delay commutator. Lanes 1 and 3 are delayed by
D words, a switch crosses the lane pairs while word-index bit log2(D) is set,
and lanes 0 and 2 are delayed by D words after the switch. Both delays share
one line. This exchanges the stage's pairing bit, held in word-index bit
log2(D), with the already processed bit in lane bit 0. Stage 10 pairs lanes
0 with 2 and 1 with 3 across lane bit 1 (b1). Stage 11 swaps b0 from
word-index bit 0 into lane bit 0 with a one-word commutator. The frame then
leaves the stages in natural order of the array a, and the reorder buffer
returns bin k from a[bitrev11(k)].

Both buffers hold two frames in four banks each, one bank per lane. The input
buffer places sample n in bank (b1, b0 XOR b10), and the reorder buffer places
element n in bank (b1 XOR b9, b0 XOR b10). A written word then falls into four
different banks, and so do the four samples of a read word.

Twiddles
~~~~~~~~

An even stage has three twiddle lookups (``hwk_fft_twiddle``) and three
multipliers (``hwk_fft_cmul``). Lanes 1 and 3 need a general twiddle on almost
every word and own one each. Lanes 0 and 2 need one only while the stage's
pairing bit (word-index bit log2(D)) is set, so they share the third. To keep
them from needing it in the same cycle, the butterfly of lanes 2 and 3 works
D words behind that of lanes 0 and 1, and lanes 0 and 1 wait D words after
their twiddle so that the word leaves whole. Both waits share one delay line
of D words × 128 bits. The pairing bit of the early lanes is set only from
word D of a frame on, when the late lanes hold the same frame with the bit
clear, so the shared multiplier is never claimed twice, with or without
gaps between frames.

The lookup takes the exponent m = e·4^j of W_2048, folds it into the first
octant, reads the generated table (``hwk_fft_twiddle_rom``, made by
``rtl/fft/gen_fft_twiddle.py``) and unfolds the result by octant, quadrant and
direction in four cycles. The multiplier takes the 18-bit components with
two fraction bits that the stage's butterflies keep, and forms the exact
products from three registered products, wr·(ar + ai), ar·(wi - wr) and
ai·(wr + wi). Each is built from two registered partial products of the 19-bit
data side with the upper 9 and the lower 8 bits of the 17-bit twiddle side.
Every exact product and sum stays below 2^33 in magnitude, so the 34-bit
sums may wrap in between. The real part is the first less the third and the
imaginary part the first plus the second, so the rounding and clipping are
those of the four-product form. The multiplier takes five cycles. Elements
with e = 0 or e = L/4 take a delay-matched bypass, which rounds them to 16
bits in its first cycle and applies -j in its second, so that no cycle holds
two carry chains. In stage 10 the lanes that need W_8^1 and W_8^3 share the single
constant 23170, which ``hwk_fft_c8mul`` applies by shift and add to the exact
sum or difference of the two components, so the rounding is that of the
general multiplier, to a multiple of 1/4.

Fraction bits
~~~~~~~~~~~~~

The butterflies of stages 1, 3, 5, 7 and 9 (``hwk_fft_bfly_keep``) pass
17-bit components to the next stage, the low bit being the fraction, and
the -j rotation after them works on 17 bits. The even stage that follows
carries the upper 16 bits of each component in its 128-bit commutator and
lane delay as before, and the fraction bits in lines of their own (8 bits
per word in the commutator, 4 in the lane delay), so that the 128-bit lines
keep their macros. Its butterflies (``hwk_fft_bfly_quarter``, as in stage
10) pass 18-bit components with two fraction bits through a three-word
alignment register to the multipliers and the bypass, and only the output
word of the stage is 16 bits. ``hwk_fft_bfly``, used in stage 11, takes the
input component type as a parameter and rounds away as many fraction bits as
that type carries above 16 bits.

Stages 9, 10 and 11 work within blocks of eight elements and all sit in the
output part, so their wider words never cross a part boundary, and every word
between parts is 16 bits. Stage 10 takes the 17-bit components of stage 9
directly. Its butterflies (``hwk_fft_bfly_quarter``) and its W_8 constant
multipliers pass 18-bit components with two fraction bits, and its 144-bit
output word goes through the one-word commutator of stage 11, whose
butterflies (``hwk_fft_bfly`` taking the 18-bit components) round by the
stage shift plus both fraction bits. The three stages therefore round only in the W_8 products and
at the output of stage 11.

Frame records
~~~~~~~~~~~~~

Each frame receives a three-bit id as its word 0 enters. The output part
keeps the frame's metadata, block exponent and saturation flag by id. The
input part writes the metadata as word 0 enters, which also clears the flag,
and the exponent, the schedule's bit count less the normalization, as the
frame leaves the input buffer. Every stage reports clipping together with
the id of the frame at its output, registered, and the reports are gathered
into the frame's entry. An even stage keeps the clipping of its early lanes
by frame id and reports it with the frame's last output word. Ids are
given in order, so frame n after reset has id n mod 8, and eight ids cover
the at most five frames in flight. The output register copies the entry at
word 0 and holds it for the frame. That every frame leaves with its own
entry, and with its flag set exactly when one of its stages clipped, is
proved part by part with the arithmetic cut (``fft_top`` in the test plan).

Layout parts
~~~~~~~~~~~~

For layout the engine is cut along its pipeline into six modules, each
synthesized and laid out alone, and ``hwk_fft_top`` only connects them.

.. list-table::
   :header-rows: 1

   * - Part
     - Contents
   * - ``hwk_fft_input``
     - input port register, frame ids, input buffer, pad line, record writes
   * - ``hwk_fft_pair0`` to ``hwk_fft_pair3``
     - stages 2j+1 and 2j+2 for j = 0 to 3 (``hwk_fft_pair``)
   * - ``hwk_fft_output``
     - stages 9, 10 and 11, reorder buffer, frame records, output register

A frame passes from part to part as its word, valid, first, word index and
control record (id, direction and schedule). The input part also sends the
two record writes to the output part, and each pair sends the clipping
reports of its two stages. Every link runs forward. Each cut lies at the
registers that already end a stage, and every output port of every part is
driven by a flop. Each pair and the output part also register their inputs
(the frame, the records and the clipping reports), because the first stage of
a part would otherwise take the frame valid and word index from the port
through its commutator into its butterflies, far past the input budget of
150 ps that held when they were added. They are kept under the present
budget of 1,000 ps. The five cycles come out of the pad line, so the latency
stays at exactly four frames.

Memories
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Memory
     - Size
     - Organisation
   * - Input buffer
     - 2 frames of 2048 samples × 32 bits
     - eight banks (``hwk_fft_bank``) of 512 × 32
   * - Reorder buffer
     - 2 frames of 2048 samples × 32 bits
     - eight banks (``hwk_fft_bank``) of 512 × 32
   * - Pad line
     - 102 words × 128 bits
     - ``hwk_ram_sp`` of 51 × 256, alternate cycles
   * - Stage 2 commutator and stage 2 lane delay
     - 256 words × 128 bits each
     - ``hwk_ram_sp`` of 128 × 256 each, alternate cycles
   * - Stage 2 fraction lines
     - 256 words × 8 bits and 256 words × 4 bits
     - ``hwk_ram_sp`` of 128 × 16 and 128 × 8, alternate cycles
   * - Stage 3 commutator
     - 128 words × 128 bits
     - ``hwk_ram_sp`` of 64 × 256, alternate cycles
   * - Stage 4 commutator and stage 4 lane delay
     - 64 words × 128 bits each
     - ``hwk_ram_sp`` of 32 × 256 each, alternate cycles
   * - Stage 5 commutator
     - 32 words × 128 bits
     - ``hwk_ram_sp`` of 16 × 256, alternate cycles
   * - Commutators of stages 6 to 11, lane delays of stages 6 and 8,
       fraction lines of stages 4 to 8
     - 64 words × 8 bits, 16 words × 128 bits or fewer, one word × 144
       bits in stage 11
     - flops

A bank is two ``hwk_ram_sp`` of 256 × 32, one for each half of its addresses,
so that it maps to two 256 × 32 macros instead of one 2048-entry macro. A
delay line held in a single-port RAM writes two words to one entry on odd
cycles and reads the oldest entry on even cycles. The second word of the
entry is kept in a register of 128 bits for one cycle. Every RAM of the
engine is read only in the cycle after its read, so every one clears
``HoldRead``. The twiddle tables are
constant logic, and no twiddle is stored in RAM.

Area
~~~~

The multipliers set the engine's size. At four samples per clock three of the
four elements of an even stage need a general twiddle in the busiest words,
so three multipliers per even stage is the least that keeps the rate, and the
twelve of them take about half the engine. Further cuts would need a lower
rate, a higher radix with fewer general-twiddle stages (which changes the
arithmetic above and the model), or narrower data.

Before the cut and before the fraction bit, the flat ASAP7 synthesis of the
engine alone (``make synth UNIT=fft``, the flow's speed ABC script, slow
corner, before placement) gave 150,388 cells, 46,903 um2 with 39 RAM macros,
and +412.9 ps of worst setup slack at 533 MHz. The slowest paths are the 17x8 partial products. Before lanes 0
and 2 shared a multiplier, before the three-product form and with the stage 5
commutator in flops, it gave 190,231 cells, 47,442 um2 with 36 macros, and
+351.7 ps. The fast corner shows -2.0 ps of hold slack into the RAM macros'
data pins with ideal clocks, as it did before.

The parts are measured with Yosys and the ASAP7 slow-corner libraries
(``make submodules UNIT=fft``, which keeps the parts as modules and flattens
each of them, with the same ``read_slang``, ``synth``, ``dfflibmap``, ``abc -D
1876`` and ``stat`` steps as ``syn/parts_fft.sh``). The same script gives 122,200
cells for the whole engine before the cut, where the flow gave 150,388. A
layout run takes at most 40,000 cells after synthesis.

.. list-table:: Cells of the layout parts
   :header-rows: 1

   * - Part
     - Cells
     - Flops
     - Macros
   * - ``hwk_fft_input``
     - 4,648
     - 1,139
     - 17
   * - ``hwk_fft_pair0``
     - 26,433
     - 4,452
     - 4
   * - ``hwk_fft_pair1``
     - 26,701
     - 5,567
     - 3
   * - ``hwk_fft_pair2``
     - 27,763
     - 8,285
     - 1
   * - ``hwk_fft_pair3``
     - 24,150
     - 5,657
     - 0
   * - ``hwk_fft_output``
     - 11,278
     - 3,119
     - 16
   * - total
     - 120,973
     - 28,219
     - 41

The cells include the macros. Each pair holds one even stage with its three
multipliers, which take about 15,000 of its cells, so no two even stages fit
in one part. ``hwk_fft_pair2`` is the largest because the commutator and lane
delay of stage 6 (16 words each) are flops.

The figures of ``hwk_fft_output`` in this section predate the two fraction
bits from stage 10 to stage 11. They widen the output registers of stage 10,
its two constant multipliers and the commutator of stage 11, about 170 flops
by the register widths, and the part was not synthesized again.

Two parts were also synthesized and timed by the flow alone (``make synth``
with ``DESIGN_NAME`` set to the part, the speed ABC script, slow corner,
before placement). The fast corner shows -2.0 ps of hold slack into the RAM
macros of both, with ideal clocks.

.. list-table:: Flow synthesis of two parts
   :header-rows: 1

   * - Part
     - Cells
     - Area (um2)
     - Macros
     - Worst setup slack (ps)
   * - ``hwk_fft_pair0``
     - 33,363
     - 10,865
     - 4
     - +410.7
   * - ``hwk_fft_pair2``
     - 33,319
     - 7,213
     - 1
     - +397.7

With the present SDC, which gives an input 1,000 ps of logic to its first
register, every part meets 533 MHz in ``make synth UNIT=name``:
``hwk_fft_input`` by 27.9 ps, ``hwk_fft_output`` by 178.6 ps and each pair
by PAIRS. The worst path of every pair runs from the
output frame control register to ``out_ctl_o``, and that of the input part
from ``in_first_q`` to ``meta_record_o``. The flow counts 1.21 to 1.26 times
the cells of the Yosys script. With the arithmetic used before, the same parts counted
123,091 cells in all, 891 more than the engine before the cut, because
constants and unused record bits no longer cross the part boundaries. The
fraction bits add 390 cells and two macros.

The read hold register of ``hwk_ram_sp`` kept the last read word of every
macro and selected it while no read was pending. In a synthesis that kept the
hierarchy, before the cut, the 39 wrappers took about 8,600 cells, 2,855 of
them flops. The engine clears ``HoldRead`` on every RAM, which took the
parts from 123,481 cells and 28,337 flops to 120,032 cells and 27,305 flops,
nearly all of it in the banks of the input and reorder buffers. The input
registers of the pairs and the output part then added 913 flops, which the
table above includes. The flattened
delay lines gain little, because synthesis had already found that their read
cycles alternate with the writes and kept only the upper half of the hold
register, which the line's own 128-bit register now replaces.

The table below gives simple-gate counts from a Yosys synthesis that keeps
the module hierarchy (``syn/hier_fft.ys``), before and after the multiplier
sharing. With
the hierarchy kept, constants do not cross module boundaries, so the twiddle
tables of stages 4 to 8 count in full here although the flat synthesis folds
most of them away.

.. list-table::
   :header-rows: 1

   * - Modules
     - Gates, 16 multipliers
     - Gates, 12 multipliers
   * - ``hwk_fft_cmul``
     - 121,712
     - 78,192
   * - ``hwk_fft_twiddle_rom``
     - 21,114
     - 15,882
   * - ``hwk_fft_twiddle``
     - 7,504
     - 5,628
   * - ``hwk_fft_bfly``
     - 14,124
     - 14,124
   * - ``hwk_fft_delay``
     - 9,710
     - 9,386
   * - ``hwk_fft_stage_even``
     - 9,270
     - 9,847
   * - ``hwk_ram_sp``
     - 4,240
     - 5,788
   * - all others
     - 14,338
     - 15,103
   * - total
     - 202,012
     - 153,950

Reset schedules
---------------

The acquisition registers reset to the forward schedule ``01010101011`` and
the inverse schedule ``11110101010``. Schedules are written here with
stage 11 on the left and stage 1 on the right. Both were chosen by the
scaling method above, with every one of the 2048 possible schedules run
through the bit-accurate model for each direction.

The input classes are those the acquisition path feeds, each with one frame
at 0, -12 and -24 dB. Forward frames are complex Gaussian noise and
snapshot-like frames (4-bit odd-level samples of a C/A code at 2.048 Msps,
45 dB-Hz, wiped off with a carrier table). Inverse frames are the products
of a snapshot spectrum with the conjugated spectrum of the code replica, at
40 dB-Hz and at 55 dB-Hz, the latter with a strong correlation peak. The
frames and their double-precision transforms are written by
``dv/tests/cases/gen_fft_frames.py``. A schedule's worst case is its highest
EVM over the classes and levels.

Because stages 1, 3, 5, 7 and 9 do not round, a shift can move between the
two stages of a pair without changing any output, unless the first of them
clips. Several schedules therefore tie with the reset schedules, and a search
counts the reset schedules as best when no schedule is strictly better. The
tied schedules give the same outputs on every case frame, so EVM cannot
separate them, and the reset schedules are kept among them. The tables give
the EVM of the specified arithmetic (``fft/schedules``).

.. list-table:: Forward schedules
   :header-rows: 1

   * - Schedule
     - 0 dB
     - -12 dB
     - -24 dB
     - Worst
   * - ``01010101011`` (chosen)
     - -72.31
     - -76.44
     - -71.94
     - -71.94
   * - ``01001100111``
     - -72.31
     - -76.44
     - -71.94
     - -71.94
   * - ``00110101011``
     - -72.31
     - -76.44
     - -71.94
     - -71.94
   * - ``00000111111``
     - -65.46
     - -69.45
     - -65.11
     - -65.11
   * - ``10101010101``
     - -77.15
     - -27.41
     - -45.17
     - -27.41
   * - ``11111111111``
     - -51.21
     - -55.23
     - -51.00
     - -51.00

.. list-table:: Inverse schedules
   :header-rows: 1

   * - Schedule
     - 0 dB
     - -12 dB
     - -24 dB
     - Worst
   * - ``11110101010`` (chosen)
     - -70.55
     - -72.37
     - -71.36
     - -70.55
   * - ``11110100110``
     - -70.55
     - -72.37
     - -71.36
     - -70.55
   * - ``11101101010``
     - -70.55
     - -72.37
     - -71.36
     - -70.55
   * - ``00000111111``
     - -61.74
     - -63.39
     - -60.90
     - -60.90
   * - ``10101010101``
     - -73.28
     - -40.58
     - -40.12
     - -40.12
   * - ``11111111111``
     - -47.78
     - -49.32
     - -48.30
     - -47.78

EVM values are in dB. The search is also the ``fft/schedules`` run of
``make test`` (``tb_fft +test=schedules``), which prints the best eight
schedules of each direction with the bench model and fails if a schedule is
better than the reset schedules.

The inverse reset schedule leaves stage 1 unshifted. It suits correlation
products, but it clips full-crest noise fed as an inverse frame, so noise
frames are tested with the forward reset schedule in both directions.

A single tone needs every stage shifted (``11111111111``), because its
energy gathers in one bin, and with any other schedule some stage clips. The
all-ones schedule gives the off-bin tone -63.17 dB and the on-bin tone
-73.19 dB in the worst case (``fft/evm_tone_off``, ``fft/evm_tone_on``).
The ``fft/schedules_tone`` run of ``make accept`` makes the same search with
the bench model.

The engine, fed the case frames, gives the following EVM with the
schedules named.

.. list-table:: EVM of the engine against NumPy
   :header-rows: 1

   * - Class
     - Direction
     - Schedule
     - 0 dB
     - -12 dB
     - -24 dB
   * - noise
     - forward
     - ``01010101011``
     - -75.80
     - -76.44
     - -76.33
   * - noise
     - inverse
     - ``01010101011``
     - -75.84
     - -76.10
     - -76.30
   * - snapshot
     - forward
     - ``01010101011``
     - -72.31
     - -78.29
     - -71.94
   * - snapshot
     - inverse
     - ``11110101010``
     - -74.16
     - -74.03
     - -74.12
   * - product
     - inverse
     - ``11110101010``
     - -70.55
     - -72.37
     - -71.36
   * - tone on bin 137
     - forward
     - ``11111111111``
     - -96.75
     - -84.61
     - -73.19
   * - tone on bin 137
     - inverse
     - ``11111111111``
     - -91.99
     - -84.91
     - -73.25
   * - tone at bin 137.37
     - forward
     - ``11111111111``
     - -63.25
     - -63.24
     - -63.42
   * - tone at bin 137.37
     - inverse
     - ``11111111111``
     - -63.17
     - -63.25
     - -63.25

These are the ``fft/evm_*`` runs of ``make test``, and the engine's outputs
in them equal those of ``fft_budget.py`` bit for bit. Every entry meets the
-60 dB bound.