===================================
Bingol-FRC Picture Quality
===================================

.. sectnum::

Measurement
===========

The picture quality of the motion path is measured on the NumPy model, not
on the RTL. Every output frame of a clip goes through the quarter copy, the
coarse estimate with the previous final field, the refinement, the vector
median, the occlusion unit and the pixel arithmetic of the interface
specification (section "Pixel arithmetic"). The same clips are converted by the minterpolate filter of
ffmpeg, and both results are compared with the scene rendered at the output
instant. ``make quality`` runs every clip, and the test ``quality_short``
runs the two clips marked short within the time of ``make test``.

Rendering
---------

A clip is drawn from still frames of ffmpeg sources on a fine grid of twice
its resolution, and each clip sample is the rounded mean of 2x2 fine samples.
Chroma is drawn at full fine resolution and taken at the even clip columns.
A layer that moves v pixels per input frame moves 2v fine samples, so the
scene at phase k of the pair (n, n + 1) is exact whenever ``2 * v * k / 16``
is whole for every layer. Every clip is measured at k = 8, which holds for
any integer v, and clips whose layers all move by even vectors are also
measured at k = 4 and k = 12. The rendered truth of an output frame is the
same drawing at instant ``16n + k`` in sixteenths of a frame.

Each source is rendered once at the clip's own resolution and scaled to the
fine grid with the bicubic filter. The background is rendered on a canvas
that is 128 by 64 pixels per frame larger than the clip whatever the pan, so
the texture has the same scale in every clip. Objects are rectangles cut from
their own source, drawn in front of the background in the order listed.

Clips
-----

A clip is a text entry in ``dv/tests/cases`` named ``quality_*.clip``, of
which the keys are given in the following table.

===========  =================================================================
Key          Value
===========  =================================================================
width        Clip width in pixels
height       Clip height in pixels
frames       Input frames
phases       Phases k measured in every pair
warmup       Input pairs whose output frames are not scored, 4 when absent
source       ffmpeg source graph of the background, ``{clip}`` and ``{fine}``
             standing for its size at clip and fine resolution
pan          Background motion per input frame, x and y in pixels
object       Width, height, position in frame 0 and motion per input frame
             of an object, followed by its source graph
short        ``yes`` for the clips of the short test
===========  =================================================================

The clips are listed in the following table. Every clip has 8 input frames,
and the first four pairs are not scored, which leaves the coarse search time
to find a full-range pan from the zero field. The Mandelbrot background is
centred on (-0.743643887037151, 0.13182590420533) with a scale of 0.0005, and
the test pattern is testsrc2.

=========================  ========  ==========  ==================  =====================================
Clip                       Size      Phases      Background          Objects
=========================  ========  ==========  ==================  =====================================
quality_pan_2_0            512x256   4, 8, 12    Mandelbrot, (2, 0)  None
quality_pan_3_1            512x256   8           Mandelbrot, (3, 1)  None
quality_pan_m12_6          512x256   4, 8, 12    testsrc2, (-12, 6)  None
quality_pan_33_m15         512x256   8           Mandelbrot,         None
                                                 (33, -15)
quality_pan_64_32          512x256   4, 8, 12    Mandelbrot,         None
                                                 (64, 32)
quality_pan_m127_63        512x256   8           Mandelbrot,         None
                                                 (-127, 63)
quality_pan_128_m64        512x256   4, 8, 12    Mandelbrot,         None
                                                 (128, -64)
quality_cross_still        512x256   4, 8, 12    Mandelbrot, still   160x112 (24, 0), 128x128 (-22, -2)
quality_cross_pan          512x256   8           testsrc2, (3, 0)    160x112 (17, 1), 128x128 (-31, -3)
quality_short_pan_7_m3     256x128   8           Mandelbrot,         None
                                                 (7, -3)
quality_short_cross        256x128   8           Mandelbrot, still   80x56 (12, 0), 64x64 (-11, -1)
=========================  ========  ==========  ==================  =====================================

Scoring
-------

The true vector of a pixel is the motion of the layer drawn there at the
output instant. A pixel is scored for the vector target when the following
conditions all hold.

* It is textured: along the weaker axis of the structure tensor of the
  truth's luma over its 5x3 neighbourhood, the RMS gradient is at least 8
  codes per pixel. An edge has one strong axis only, and its motion along the
  edge cannot be measured.
* Both ends of its true trajectory, ``p - f(u)`` in A and ``p + u - f(u)`` in
  B, lie at least 2 columns and 1 line inside the picture.
* Its layer is the same over 9x9 pixels at the output instant, and both ends
  lie in the same layer over 5x5 pixels of A and of B, so pixels that are
  covered or uncovered between A and B are left out.

A scored pixel counts when its vector after the median equals the true
vector. PSNR is taken on luma over every pixel whose two ends lie inside the
picture, covered and uncovered pixels included, with a peak of 1023 for the
model. minterpolate works on 8-bit luma, ``(Y + 2) >> 2`` of each input
frame, and its PSNR is taken against the same conversion of the truth with a
peak of 255. It is given one more input frame of the scene than the model,
because it stops before the last input frame, and its output frames at the
input instants must equal the inputs or the clip fails.

The minterpolate filter runs at ``16 / gcd(16, phases)`` times the input rate
with the following options.

.. code-block:: text

   mi_mode=mci:mc_mode=aobmc:me_mode=bidir:me=epzs:mb_size=16:
   search_param=128:vsbmc=1:scd=none

The model runs with the register values of the following table.

===============  ============  ===============================================
Register         Value         Fields
===============  ============  ===============================================
``SEARCH``       0x00400080    X = 128, Y = 64
``COARSE_CTRL``  0x00100200    THRESH = 512, PENALTY = 16
``COARSE_SEED``  0x00000001
``REFINE_CTRL``  0x0000010D    K = 13, CENTER = 1
``OCC_CTRL``     0x00040800    BME = 2048, DIV = 4
``FADE_CTRL``    0x00061000    BME = 4096, SHIFT = 6, UNRELIABLE = 0
===============  ============  ===============================================

Targets
-------

Every clip is checked against the targets of the following table, and a
missed target is a failed check.

======================================  =====================================
Figure                                  Target
======================================  =====================================
Scored pixels with the true vector      At least 97%
PSNR of every scored output frame       At least 38 dB
PSNR over the scored frames             At least that of minterpolate less
                                        1 dB
======================================  =====================================

The PSNR of the same frames interpolated along the true vectors by the same
pixel arithmetic is printed for every clip as a reference. On a pan it shows
what the bilinear sum reaches with perfect vectors. On a crossing it is only
a guide, because it blends both frames over covered and uncovered pixels
too.

Results
-------

The following figures were measured by ``make quality`` with the register
values above. A figure below its target is a failed check.

======================  =======  ===========  ==========  ============  =================
Clip                    True     Worst frame  Pooled      minterpolate  True vectors,
                        vectors  PSNR (dB)    PSNR (dB)   PSNR (dB)     pooled / worst
======================  =======  ===========  ==========  ============  =================
quality_pan_2_0         100.00%  36.38        38.19       31.02         38.19 / 36.38
quality_pan_3_1         99.03%   32.52        32.59       27.46         33.27 / 33.26
quality_pan_m12_6       98.58%   47.23        51.01       40.40         57.67 / 55.32
quality_pan_33_m15      94.59%   29.05        29.26       25.11         33.32 / 33.29
quality_pan_64_32       100.00%  66.70        68.93       25.94         exact
quality_pan_m127_63     91.15%   27.23        28.67       22.87         34.17 / 33.39
quality_pan_128_m64     100.00%  54.20        58.04       23.80         exact
quality_cross_still     99.98%   31.24        32.42       31.98         34.64 / 32.90
quality_cross_pan       92.31%   26.78        28.29       28.78         28.05 / 27.01
quality_short_pan_7_m3  98.33%   32.32        33.17       26.22         34.71 / 34.55
quality_short_cross     99.14%   30.83        31.42       29.58         33.67 / 33.00
======================  =======  ===========  ==========  ============  =================

The 97% target is missed on three clips and the 38 dB target on eight, and the
model is within 1 dB of minterpolate or better on every clip. The test
``quality_short`` therefore fails on the PSNR of both of its clips.

Causes of the missed targets
============================

The figures of this section were measured by
``python3 dv/quality/quality.py --diagnose``, which runs the clips of
``make quality`` and adds up to four lines for each. For the scored pixels it
counts the coarse vectors, doubled, that lie within 8 pixels of the true
vector in both components (so the refinement's search box holds the true
vector), the refined vectors that are true, and the filtered vectors that
are true. Every miss is charged to the first stage that loses it, and the
misses within 8 pixels of a layer edge at the output instant, or with an
end within 8 pixels of the picture border, are counted as well. The figures
of every clip are given in the following table.

======================  ========  =========  =======  ======  ======  ======  ======  ======
Clip                    Coarse    Refined    Median   Misses  Coarse  Refine  Median  Edge /
                        in reach  true       true                                     border
======================  ========  =========  =======  ======  ======  ======  ======  ======
quality_pan_2_0         100.00%   100.00%    100.00%  0       0       0       0       0 / 0
quality_pan_3_1         99.67%    98.92%     99.03%   2417    790     1495    132     0 / 589
quality_pan_m12_6       98.72%    98.47%     98.58%   165     142     16      7       0 / 151
quality_pan_33_m15      95.06%    94.19%     94.59%   11863   10540   1270    53      0 / 1103
quality_pan_64_32       100.00%   100.00%    100.00%  0       0       0       0       0 / 0
quality_pan_m127_63     91.72%    90.78%     91.15%   9842    9032    753     57      0 / 1540
quality_pan_128_m64     100.00%   100.00%    100.00%  0       0       0       0       0 / 0
quality_cross_still     99.98%    99.98%     99.98%   151     150     0       1       151 / 0
quality_cross_pan       93.34%    91.85%     92.31%   3094    2634    422     38      630 / 358
quality_short_pan_7_m3  99.48%    98.14%     98.33%   726     224     460     42      0 / 517
quality_short_cross     99.18%    99.08%     99.14%   330     302     26      2       161 / 0
======================  ========  =========  =======  ======  ======  ======  ======  ======

True vectors
------------

On the three clips below 97%, most misses are lost in the coarse field. The
coarse vector of the pixel's block lies more than 8 pixels from the true
vector, and the refinement cannot leave C +/- 8, which also clamps the H and
V candidates that hold the true vector. The refinement and the median lose
little, and about one miss in ten has an end near the border. The misses
are not a matter of convergence either. The global vector is next to the
true motion from the second pair on, the scored frames start at the fifth
pair, and the share of true vectors in the three scored frames is 93.8%,
94.3% and 95.7% in ``quality_pan_33_m15`` and 94.4%, 89.9% and 88.0% in
``quality_pan_m127_63`` (``frames.log`` of the quality run).

The wrong blocks are isolated blocks inside the texture. Every clip below
target moves by odd vectors, which are half a sample at quarter resolution,
so no coarse candidate matches exactly. The following table gives, for the
blocks of the scored frames whose centre pixel is scored and out of reach,
how many hold the zero vector and the median SAD of three vectors. These are
the vector chosen, the best quarter vector within one quarter sample of the
true motion, and the best vector of the whole range.

======================  ======  ====  ======  ==========  ========
Clip                    Blocks  Zero  Chosen  Near true   Best in
                                      SAD     motion SAD  range SAD
======================  ======  ====  ======  ==========  ========
quality_pan_3_1         14      0     234     248         98
quality_pan_33_m15      174     149   245     256         88
quality_pan_m127_63     150     91    219     251         51
quality_cross_pan       41      13    110     187         0
quality_short_pan_7_m3  3       0     304     270         50
quality_short_cross     2       2     159     166         60
======================  ======  ====  ======  ==========  ========

On the three clips below target the best vector next to the true motion
costs more than the chosen one in the median, and far more than the best
vector of the range, so the match cost itself points away from the motion
and a wider search would not help. Most of these blocks in the odd pans hold
the zero vector. The pans by even vectors, whose quarter-resolution motion
is whole, reach 98.6% to 100%.

No register value removes the cause, because no register adds a cost to the
zero candidate or changes the SAD of the others. On
``quality_pan_33_m15`` the following values were tried one at a time from
those of the register table, with the true-vector share shown.

=============================  ============
Value                          True vectors
=============================  ============
As in the register table       94.59%
PENALTY = 0                    93.57%
PENALTY = 64                   94.20%
PENALTY = 255                  0.00%
K = 0                          93.67%
K = 64                         94.56%
=============================  ============

With a penalty of 255 the random updates never win, so the field never
leaves zero. A cost of 64 added to the zero candidate, which the
specification does not provide, was tried on a copy of the model outside the
repository. It raised ``quality_pan_33_m15`` to 98.26% and
``quality_pan_m127_63`` to 95.06%, and left ``quality_cross_pan``,
``quality_cross_still`` and ``quality_short_cross`` unchanged, because their
global vector is zero and the global candidate carries no cost.

In ``quality_cross_pan`` the objects moving by (17, 1) and (-31, -3) lose
vectors as the odd pans do. The testsrc2 background is scored on about 1,300
pixels a frame, in its lower right corner, and in the sixth pair 565 of its
1,309 scored pixels lose the true vector (3, 0). Their blocks hold vectors
near (-30, 2), which spread there from the object that starts in that corner,
because a mostly flat block matches such a candidate as well as the
background motion.

On ``quality_pan_3_1`` and ``quality_short_pan_7_m3`` the refinement loses
more than the coarse field, but both clips reach the target.

PSNR
----

The truth is drawn by the same renderer as the input frames and is
consistent with them. For every sub-pixel offset of the A end, a 6x6 filter
of A fitted on the even lines of the scored pixels reproduces the truth on
the odd lines to 49.4 dB or better on every clip, exactly on the two pans
whose ends are whole samples, and the centre of every fitted filter lies
within 0.01 pixels of the true end. The truth is therefore a plain shift of
the scene in the input frames, with no offset or scale of its own.

At a half-sample position the bilinear sum of the interpolator is a two-tap
average in each axis, and it takes much of the Mandelbrot detail away.
Interpolated along the true vectors, the clips with half-sample ends on
Mandelbrot detail reach only 27.0 to 36.4 dB in their worst frames (last
column of the results table), while the test pattern pan reaches 55.3 dB.
The 38 dB target therefore cannot be met on these clips with the bilinear sum
of the interface specification (section "Pixel arithmetic"), even with the
true vectors. The model's worst frames lie up to 6.2 dB below the true-vector
figure, mostly because of the wrong vectors of section "True vectors". The
pans whose ends are whole samples at every measured phase
(``quality_pan_64_32`` and ``quality_pan_128_m64``) and the test pattern pan
pass.
