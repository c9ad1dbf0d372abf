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
specification (section "Pixel arithmetic"). The same clips are converted by
the minterpolate filter of ffmpeg, and both results are compared with the
scene rendered at the output instant. ``make quality`` runs every clip, two
at a time, and the test ``quality_short`` runs the two clips marked short,
one at a time, within the time of ``make test``.

The clips come in two sets of eleven with the same scenes. The
point-rendered set samples each source once per clip pixel and scales it up,
and the camera-like set integrates each source over the pixel area as a
camera sensor does. Both sets are measured against the same targets.

Point-rendered clips
--------------------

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

Camera-like clips
-----------------

A clip entry with the key ``supersample`` is rendered as a camera would
record the scene. Each source is rendered by ffmpeg with N points per clip
pixel in each axis, and each clip sample is the rounded mean of the N x N
points that fall inside its pixel. Every camera-like clip uses N = 4,
so a clip pixel holds 2x2 fine samples of 2x2 points each, and the mean is
taken once over all 16 points without rounding at the fine grid. Chroma is
averaged over the pixel in the same way and taken at the even clip columns.

A layer that moves v pixels per input frame moves N v points, so the scene at
phase k is exact whenever ``N * v * k / 16`` is whole. With N = 4 this holds
at k = 4, 8 and 12 for every integer motion, and the rendered truth of an
output frame is the same integration at instant ``16n + k`` with every layer
at its true sub-pixel position. The layer index of a clip pixel is taken at
its centre point.

The canvas, the path of the window over it, the objects, their motion and
the phases are those of the point-rendered twin (section "Clips"). The
ffmpeg graphs differ only in the size of the render and in the bicubic
scaling, which the camera-like graphs leave out. ffmpeg's Mandelbrot source
scales its coordinates with the picture width, so a render at four times the
size covers the same region of the plane with 16 points per clip pixel. The
point-rendered clips take one Mandelbrot sample per clip pixel, which
aliases the fine filaments, and the bicubic scaling to the fine grid keeps
that aliasing. The test pattern is laid out in proportion to its size, so
its camera-like render shows nearly the same picture with anti-aliased
edges.

A Mandelbrot canvas of the 512x256 clips is 6144x3072 points, which takes
ffmpeg about 13 s and 1.1 GB when run alone. Renders are kept in the work
folder under a hash of the ffmpeg command.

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
supersample  Points per clip pixel in each axis of a camera-like clip, with
             ``{super}`` in its source graphs standing for the size of the
             render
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

Each point-rendered clip has a camera-like twin with ``supersample 4``, as
the following table shows. The twins of the two short clips are named
``small`` and are not part of the short test.

=========================  ================================
Point-rendered clip        Camera-like clip
=========================  ================================
quality_pan_2_0            quality_camera_pan_2_0
quality_pan_3_1            quality_camera_pan_3_1
quality_pan_m12_6          quality_camera_pan_m12_6
quality_pan_33_m15         quality_camera_pan_33_m15
quality_pan_64_32          quality_camera_pan_64_32
quality_pan_m127_63        quality_camera_pan_m127_63
quality_pan_128_m64        quality_camera_pan_128_m64
quality_cross_still        quality_camera_cross_still
quality_cross_pan          quality_camera_cross_pan
quality_short_pan_7_m3     quality_camera_small_pan_7_m3
quality_short_cross        quality_camera_small_cross
=========================  ================================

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

==================  ============  ============================================
Register            Value         Fields
==================  ============  ============================================
``SEARCH``          0x00400080    X = 128, Y = 64
``COARSE_CTRL``     0x00100200    THRESH = 512, PENALTY = 16
``COARSE_PENALTY``  0x00C01804    SPATIAL = 4, TEMPORAL = 24, ZERO = 192,
                                  GLOBAL = 0 (the reset value)
``COARSE_SEED``     0x00000001
``REFINE_CTRL``     0x0000010D    K = 13, CENTER = 1
``OCC_CTRL``        0x00040800    BME = 2048, DIV = 4
``FADE_CTRL``       0x00061000    BME = 4096, SHIFT = 6, UNRELIABLE = 0
==================  ============  ============================================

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

The figures of this section were measured by ``make quality`` with the
register values above, and a figure below its target is a failed check. The
point-rendered set gave the figures of the following table.

======================  =======  ===========  ==========  ============  =================
Clip                    True     Worst frame  Pooled      minterpolate  True vectors,
                        vectors  PSNR (dB)    PSNR (dB)   PSNR (dB)     pooled / worst
======================  =======  ===========  ==========  ============  =================
quality_pan_2_0         100.00%  36.38        38.19       31.02         38.19 / 36.38
quality_pan_3_1         99.06%   32.25        32.48       27.46         33.27 / 33.26
quality_pan_m12_6       97.81%   45.15        50.68       40.40         57.67 / 55.32
quality_pan_33_m15      98.89%   31.90        32.20       25.11         33.32 / 33.29
quality_pan_64_32       100.00%  63.08        66.55       25.94         exact
quality_pan_m127_63     98.35%   31.25        32.31       22.87         34.17 / 33.39
quality_pan_128_m64     100.00%  53.90        58.75       23.80         exact
quality_cross_still     99.97%   30.65        32.37       31.98         34.64 / 32.90
quality_cross_pan       90.76%   26.74        28.22       28.78         28.05 / 27.01
quality_short_pan_7_m3  98.69%   32.93        33.50       26.22         34.71 / 34.55
quality_short_cross     99.11%   30.51        31.28       29.58         33.67 / 33.00
======================  =======  ===========  ==========  ============  =================

The 97% target is missed on ``quality_cross_pan`` only and the 38 dB target
on eight clips, and the model is within 1 dB of minterpolate or better on
every clip. The test ``quality_short`` therefore fails on the PSNR of both of
its clips, whose true-vector shares meet the target.

The camera-like set gave the figures of the following table.

=============================  =======  ===========  ==========  ============  =================
Clip                           True     Worst frame  Pooled      minterpolate  True vectors,
                               vectors  PSNR (dB)    PSNR (dB)   PSNR (dB)     pooled / worst
=============================  =======  ===========  ==========  ============  =================
quality_camera_pan_2_0         100.00%  32.81        34.58       32.46         34.58 / 32.81
quality_camera_pan_3_1         99.72%   30.44        30.46       28.83         30.52 / 30.52
quality_camera_pan_m12_6       60.52%   33.74        38.68       36.34         56.25 / 54.26
quality_camera_pan_33_m15      99.54%   30.33        30.38       26.64         30.57 / 30.54
quality_camera_pan_64_32       100.00%  68.54        71.83       27.32         exact
quality_camera_pan_m127_63     99.37%   30.21        31.11       23.61         31.44 / 30.63
quality_camera_pan_128_m64     100.00%  55.57        60.63       25.66         exact
quality_camera_cross_still     99.93%   32.48        33.73       33.01         34.92 / 33.19
quality_camera_cross_pan       95.13%   27.37        29.14       28.95         27.97 / 26.94
quality_camera_small_pan_7_m3  98.49%   31.77        31.88       28.66         32.21 / 32.01
quality_camera_small_cross     99.23%   32.17        32.80       30.78         33.85 / 33.24
=============================  =======  ===========  ==========  ============  =================

In the camera-like set the 97% target is missed on
``quality_camera_pan_m12_6`` and ``quality_camera_cross_pan``, the 38 dB
target on nine clips, and the model is within 1 dB of minterpolate or better
on every clip. The clips of each set that meet each target are counted in
the following table, as ``make quality`` prints them at its end.

==============  =====  ========  ===========  ===============
Set             Clips  97% true  38 dB in     Within 1 dB of
                       vectors   every frame  minterpolate
==============  =====  ========  ===========  ===============
Point-rendered  11     10        3            11
Camera-like     11     9         2            11
==============  =====  ========  ===========  ===============

``make quality`` ran for 206 s of wall time with two clips at once, the first
renders of the camera-like sources included. Its largest process, the
ffmpeg render of a Mandelbrot canvas, took 1.1 GB.

Coarse penalties
================

The reset value of ``COARSE_PENALTY`` was chosen on the model with clips of
its own, which share no texture or motion with the measured clips. The
measured clips were not run while the value was chosen.

Tuning clips
------------

The tuning clips are entries in ``dv/tests/cases`` named ``tune_*.clip``,
rendered and scored as the quality clips are. They are listed in the
following table. Mandelbrot A is centred on (-1.25066, 0.02012) with a scale
of 0.0004, B on (-0.16070135, 1.0375665) with a scale of 0.0005 and C on
(-0.7453, 0.1127) with a scale of 0.0008. Perlin n is ffmpeg's perlin source
with 6 octaves, a persistence of 0.9, a scale of 12 and seed n, equalised by
histeq at a strength of 0.4.

=====================  ========  ==========  ====================  ======================================
Clip                   Size      Phases      Background            Objects
=====================  ========  ==========  ====================  ======================================
tune_pan_m91_47        512x256   8           Mandelbrot A,         None
                                             (-91, 47)
tune_pan_117_m57       512x256   8           Mandelbrot C,         None
                                             (117, -57)
tune_pan_25_m9         512x256   8           Mandelbrot B, (25,    None
                                             -9)
tune_pan_5_m3          512x256   8           Perlin 19, (5, -3)    None
tune_pan_110_m54       512x256   4, 8, 12    Mandelbrot B,         None
                                             (110, -54)
tune_pan_m40_20        512x256   4, 8, 12    Perlin 23, (-40, 20)  None
tune_cross_pan         512x256   8           Perlin 31, (-5, 1)    144x96 Mandelbrot C (21, -1),
                                                                   112x112 Mandelbrot A (-27, 3)
tune_cross_still       512x256   4, 8, 12    Mandelbrot A, still   144x104 Perlin 7 (26, -2),
                                                                   120x120 Mandelbrot B (-18, 2)
=====================  ========  ==========  ====================  ======================================

Sweep
-----

``dv/quality/tune.py`` runs the model on every tuning clip for each
combination of the penalty values given to it, with the other registers of
section "Scoring", and prints the share of scored pixels with the true
vector per clip. A setting is written below as SPATIAL, TEMPORAL, ZERO,
GLOBAL. The sweep went in the following steps.

1. ZERO alone, from 0 to 255. The share rose with ZERO on every odd pan,
   and the lowest clip went from 86.61% at 0 to 96.75% at 255.
2. SPATIAL and TEMPORAL at 0, 24, 64 and 128 with ZERO at 255, then SPATIAL
   at 0, 4 and 8 and TEMPORAL at 8, 16 and 32. SPATIAL at or above 8 lets
   a full-range pan settle on a wrong vector in some settings (down to
   27.25% on ``tune_pan_117_m57``), so SPATIAL was kept below the random
   update penalty of 16.
3. The best settings again with ``COARSE_SEED`` at 2 and 3. The full-range
   pans settle from the zero field through the random updates, and the
   outcome depends on the seed. (0, 0, 255, 0) scored 96.75% at seed 1 and
   0.00% at seed 2, where ``tune_pan_m91_47`` settled on a wrong vector.
4. ZERO at 64, 128 and 192 and TEMPORAL at 8, 24 and 40 with SPATIAL at 4,
   at all three seeds.

GLOBAL was held at 0, so G stays the cheapest candidate of a pan. The
setting with the highest lowest share over every tuning clip and all three
seeds was taken. The candidates that came closest are given in the
following table, with the lowest share over the clips at each seed.

=====================  =======  =======  =======  ===============
Setting                Seed 1   Seed 2   Seed 3   Mean of every
                                                  clip and seed
=====================  =======  =======  =======  ===============
(4, 24, 192, 0)        96.91%   95.02%   95.40%   98.61%
(4, 40, 255, 0)        96.88%   94.56%   97.10%   98.78%
(4, 40, 192, 0)        96.33%   94.47%   95.96%   98.66%
(4, 24, 255, 0)        97.12%   94.35%   95.89%   98.64%
(4, 8, 255, 0)         96.98%   87.63%   95.63%   98.38%
(0, 24, 255, 0)        96.93%   86.57%   95.19%   98.31%
(0, 0, 255, 0)         96.75%   0.00%    97.29%   94.51%
=====================  =======  =======  =======  ===============

The reset value is therefore 0x00C01804 (SPATIAL 4, TEMPORAL 24, ZERO 192,
GLOBAL 0). Note that the first four settings lie within 0.7% of each other
on the lowest share, which is about the spread between seeds, so the
choice among them is not sharp. No setting reached 97% on every tuning clip
at every seed.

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

=============================  ========  =========  =======  ======  ======  ======  ======  ========
Clip                           Coarse    Refined    Median   Misses  Coarse  Refine  Median  Edge /
                               in reach  true       true                                     border
=============================  ========  =========  =======  ======  ======  ======  ======  ========
quality_pan_2_0                100.00%   100.00%    100.00%  0       0       0       0       0 / 0
quality_pan_3_1                99.68%    98.95%     99.06%   2349    778     1475    96      0 / 699
quality_pan_m12_6              97.93%    97.70%     97.81%   254     230     16      8       0 / 160
quality_pan_33_m15             99.48%    98.79%     98.89%   2427    1103    1292    32      0 / 814
quality_pan_64_32              100.00%   100.00%    100.00%  0       0       0       0       0 / 0
quality_pan_m127_63            98.60%    98.29%     98.35%   1837    1549    272     16      0 / 844
quality_pan_128_m64            100.00%   100.00%    100.00%  0       0       0       0       0 / 0
quality_cross_still            99.97%    99.97%     99.97%   197     196     0       1       157 / 0
quality_cross_pan              92.05%    90.33%     90.76%   3716    3152    547     17      632 / 398
quality_short_pan_7_m3         99.52%    98.56%     98.69%   569     205     344     20      0 / 382
quality_short_cross            99.14%    99.04%     99.11%   344     316     26      2       164 / 0
quality_camera_pan_2_0         100.00%   100.00%    100.00%  0       0       0       0       0 / 0
quality_camera_pan_3_1         99.93%    99.66%     99.72%   686     166     466     54      0 / 227
quality_camera_pan_m12_6       68.22%    60.41%     60.52%   5549    4462    1042    45      0 / 2105
quality_camera_pan_33_m15      99.75%    99.50%     99.54%   989     532     411     46      0 / 671
quality_camera_pan_64_32       100.00%   100.00%    100.00%  0       0       0       0       0 / 0
quality_camera_pan_m127_63     99.58%    99.29%     99.37%   699     459     225     15      0 / 378
quality_camera_pan_128_m64     100.00%   100.00%    100.00%  0       0       0       0       0 / 0
quality_camera_cross_still     99.93%    99.93%     99.93%   480     478     0       2       435 / 0
quality_camera_cross_pan       95.71%    94.72%     95.13%   2008    1717    283     8       546 / 6
quality_camera_small_pan_7_m3  99.81%    98.24%     98.49%   646     82      548     16      0 / 430
quality_camera_small_cross     99.32%    99.19%     99.23%   294     247     44      3       115 / 0
=============================  ========  =========  =======  ======  ======  ======  ======  ========

True vectors
------------

Most misses are lost in the coarse field. The coarse vector of the pixel's
block lies more than 8 pixels from the true vector, and the refinement
cannot leave C +/- 8, which also clamps the H and V candidates that hold the
true vector. The odd pans move by half a sample at quarter resolution, so no
coarse candidate matches them exactly, and on isolated blocks of detailed
texture another candidate can cost less than the vectors next to the true
motion. With the zero candidate penalised, these pans reach 98.35% to 99.06%.
On ``quality_pan_3_1``, ``quality_pan_33_m15`` and
``quality_short_pan_7_m3`` the refinement now loses more than the coarse
field, and 30% to 67% of the misses of the odd pans have an end near the
border.

The following table gives, for the blocks of the scored frames whose centre
pixel is scored and out of reach, how many hold the zero vector and the
median SAD of three vectors. These are the vector chosen, the best quarter
vector within one quarter sample of the true motion, and the best vector of
the whole range.

=============================  ======  ====  ======  ==========  ========
Clip                           Blocks  Zero  Chosen  Near true   Best in
                                             SAD     motion SAD  range SAD
=============================  ======  ====  ======  ==========  ========
quality_pan_3_1                14      0     222     260         87
quality_pan_m12_6              2       2     2       0           0
quality_pan_33_m15             20      1     215     248         79
quality_pan_m127_63            27      8     103     228         25
quality_cross_pan              50      16    126     187         0
quality_short_pan_7_m3         3       0     261     216         114
quality_short_cross            2       2     159     166         60
quality_camera_pan_3_1         3       0     102     131         77
quality_camera_pan_m12_6       70      2     50      0           0
quality_camera_pan_33_m15      10      0     155     182         80
quality_camera_pan_m127_63     8       0     172     184         92
quality_camera_cross_pan       25      23    118     119         57
quality_camera_small_pan_7_m3  1       0     162     210         62
quality_camera_small_cross     2       2     160     154         52
=============================  ======  ====  ======  ==========  ========

In the odd pans the best vector next to the true motion still costs more
than the chosen one in the median, so the match cost points away from the
motion on these blocks. With every penalty at zero there were 174 such blocks
in ``quality_pan_33_m15`` and 150 in ``quality_pan_m127_63``, most of them
holding the zero vector. Far fewer remain, because the zero vector now needs
a SAD at least 192 lower than that of G, which carries the pan.

``quality_cross_pan`` stays below target, with 90.66%, 91.49% and 90.14% in
its three scored frames (``frames.log`` of the quality run), against 92.31%
over the clip with every penalty at zero. Its global vector is zero, because
most blocks of the flat testsrc2 background hold the zero vector, so G
offers the zero vector at no cost and ZERO has no effect. The objects moving
by (17, 1) and (-31, -3) lose vectors as the odd pans do, and 632 of its
3,716 misses lie within 8 pixels of a layer edge. The drop against the
setting with every penalty at zero was not analysed further.

PSNR
----

The truth is drawn by the same renderer as the input frames and is
consistent with them. For every sub-pixel offset of the A end, a 6x6 filter
of A fitted on the even lines of the scored pixels reproduces the truth on
the odd lines to 49.4 dB or better on every point-rendered clip, exactly on the two pans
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
true vectors. On the clips below 38 dB the model's worst frames lie up to
2.5 dB below the true-vector figure, because of the wrong vectors of section
"True vectors". The best worst frame among them is 36.38 dB
(``quality_pan_2_0``), equal to its true-vector figure. The
pans whose ends are whole samples at every measured phase
(``quality_pan_64_32`` and ``quality_pan_128_m64``) and the test pattern pan
pass.

Camera-like set
---------------

The camera-like rows of the tables above come from the same diagnosis. The
three odd pans at 512x256 keep the true vector more often than their
point-rendered twins (99.37% to 99.72% against 98.35% to 99.06%), with 3 to
10 blocks out of reach against 14 to 27. The small odd pan keeps it slightly
less often (98.49% against 98.69%).

``quality_camera_cross_pan`` misses 97% with 95.13%, against 90.76% for its
twin. Most of its misses are lost in the coarse field (1,717 of 2,008), and
23 of its 25 blocks out of reach hold the zero vector, because the global
vector of the test pattern background is zero as in the twin.

``quality_camera_pan_m12_6`` misses with 60.52%, because its coarse field
reaches the pan one input pair later than that of its twin. In pair n = 4
none of the about 1,650 scored pixels of each phase gets the true vector.
The textured blocks of the test pattern hold vectors such as (-30, 0),
(-28, 0) and (-40, -4) there, and (-12, 6) first appears in the field in
pair 5. Pairs 5 and 6 give 87% to 98% of the scored pixels the true vector,
and the twin reaches 98.5% or more in pair 4 already. The 70 blocks out of reach have a median SAD of
50 for the chosen vector and 0 near the true motion, so the match cost points
to the true motion, which the search had not yet found within the four
warm-up pairs. The test pattern has few scored pixels (14,055 in all), so
pair 4 weighs a third of the figure.

The camera-like truth at a half-sample position is not a plain shift of the
input samples. Fitted as in section "PSNR", a 6x6 filter of A reproduces it
to the figures of the following table.

=============================  ==============  ===================
Clip                           Fitted filter   Centre off the true
                               (dB)            end (pixels)
=============================  ==============  ===================
quality_camera_pan_2_0         33.13           0.002
quality_camera_pan_3_1         29.25           0.013
quality_camera_pan_m12_6       32.70           0.213
quality_camera_pan_33_m15      29.23           0.018
quality_camera_pan_64_32       exact           0.000
quality_camera_pan_m127_63     29.10           0.019
quality_camera_pan_128_m64     exact           0.000
quality_camera_cross_still     44.73           0.013
quality_camera_cross_pan       32.26           0.039
quality_camera_small_pan_7_m3  29.71           0.013
quality_camera_small_cross     40.57           0.064
=============================  ==============  ===================

Each input sample is the mean of the scene over its pixel. The detail inside
a pixel that a half-sample shift moves into its neighbour is therefore not
in the input frame, and the fit shows that a linear filter of 6x6 samples
of A comes no closer than about 29 to 33 dB on the Mandelbrot pans. Along
the true vectors the bilinear sum reaches 26.94 to 33.24 dB in the worst
frame of the eight Mandelbrot clips below 38 dB, and the model's worst
frames lie within 1.1 dB of that figure on each of them. The 38 dB target is
therefore out of reach on these eight clips with the bilinear sum of the
interface specification (section "Pixel arithmetic"), even with the true
vectors. On ``quality_camera_pan_m12_6`` the true vectors would give
54.26 dB, and the miss there follows from the late coarse field. Only the
two pans whose ends are whole samples at every measured phase pass, and on
every camera-like clip the model stays within 1 dB of minterpolate or better.
