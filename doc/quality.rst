===================================
Bingol-FRC Picture Quality
===================================

.. sectnum::

Measurement
===========

The picture quality of the motion path is measured on the NumPy model, not
on the RTL. Every output frame of a clip goes through the quarter copy, the
coarse estimate with the previous final field, the refinement, the vector
median, the occlusion unit and the pixel arithmetic of section "Pixel
arithmetic". The same clips are converted by the minterpolate filter of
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
pixel arithmetic is printed for every clip as a reference. It bounds what
any vector field can reach, because the bilinear sum blurs a detailed
texture wherever the ends of a vector fall between samples.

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

The 97% target is missed on four clips and the 38 dB target on seven, and the
model is within 1 dB of minterpolate or better on every clip. Centring the
penalty on the coarse vector (``REFINE_CTRL.CENTER``) raised the true vectors
of the failing clips by 2 to 11 points, and other values of K and of the
random-update penalty gave no further gain. Two causes remain. On detailed
texture with odd motion the zero candidate can have the lowest
quarter-resolution SAD, and the refinement cannot leave 8 pixels of the coarse
vector. The bilinear sum blurs a detailed texture wherever a vector end falls
between samples, which bounds the PSNR of every failing clip, as the last
column shows.
