# ============================================================================
# interp.py : bilinear interpolation, blend and fade
# ============================================================================

import numpy as np

from video import Frame, black_frame

FETCH_BIDIRECTIONAL = 0
FETCH_PREVIOUS = 1
FETCH_NEXT = 2
PHASE_ONE = 16
FADE_ONE = 16


# ============================================================================
# Per-pixel motion
# ============================================================================
class Motion:
    """Vector, fetch mode and fade of every output pixel, [height, width]."""

    def __init__(self, width, height, vector_x=0, vector_y=0,
                 fetch=FETCH_BIDIRECTIONAL, fade=0):
        shape = (height, width)
        self.vector_x = np.broadcast_to(np.asarray(vector_x, dtype=np.int64), shape)
        self.vector_y = np.broadcast_to(np.asarray(vector_y, dtype=np.int64), shape)
        self.fetch = np.broadcast_to(np.asarray(fetch, dtype=np.int64), shape)
        self.fade = np.broadcast_to(np.asarray(fade, dtype=np.int64), shape)


def blend_weights(fetch, k):
    weight_a = np.where(fetch == FETCH_PREVIOUS, PHASE_ONE,
                        np.where(fetch == FETCH_NEXT, 0, PHASE_ONE - k))
    return weight_a, PHASE_ONE - weight_a


# ============================================================================
# Positions
# ============================================================================
def split_eighths(position8):
    return position8 >> 3, position8 & 7


def luma_position(position16):
    return split_eighths((position16 + 1) >> 1)


def chroma_position(position32):
    return split_eighths((position32 + 2) >> 2)


def bilinear(samples, columns, columns_next, rows, rows_next, fraction_x, fraction_y):
    return ((8 - fraction_x) * (8 - fraction_y) * samples[rows, columns]
            + fraction_x * (8 - fraction_y) * samples[rows, columns_next]
            + (8 - fraction_x) * fraction_y * samples[rows_next, columns]
            + fraction_x * fraction_y * samples[rows_next, columns_next])


# ============================================================================
# One reference frame at a displacement
# ============================================================================
def fetch(frame, x, y, move_x, move_y):
    """Bilinear luma and chroma sums of a frame for every output pixel,
    displaced by (move_x, move_y) in 1/16 luma pixel."""
    width, height = frame.width, frame.height

    luma_ix, luma_fx = luma_position(16 * x + move_x)
    luma_iy, luma_fy = luma_position(16 * y + move_y)
    rows = np.clip(luma_iy, 0, height - 1)
    rows_next = np.clip(luma_iy + 1, 0, height - 1)
    luma = bilinear(frame.luma,
                    np.clip(luma_ix, 0, width - 1), np.clip(luma_ix + 1, 0, width - 1),
                    rows, rows_next, luma_fx, luma_fy)

    # chroma on its own grid, same vector, same vertical position
    parity = x & 1
    chroma_ix, chroma_fx = chroma_position(32 * (x >> 1) + move_x)
    half = width // 2
    chroma = bilinear(frame.chroma,
                      2 * np.clip(chroma_ix, 0, half - 1) + parity,
                      2 * np.clip(chroma_ix + 1, 0, half - 1) + parity,
                      rows, rows_next, chroma_fx, luma_fy)
    return luma, chroma


# ============================================================================
# Interpolated frame
# ============================================================================
def interpolate(frame_a, frame_b, k, motion=None):
    width, height = frame_a.width, frame_a.height
    if motion is None:
        motion = Motion(width, height)
    y, x = np.mgrid[0:height, 0:width].astype(np.int64)
    wx, wy = motion.vector_x, motion.vector_y

    sum_a = fetch(frame_a, x, y, -k * wx, -k * wy)
    sum_b = fetch(frame_b, x, y, (PHASE_ONE - k) * wx, (PHASE_ONE - k) * wy)
    weight_a, weight_b = blend_weights(motion.fetch, k)
    nearer = frame_a if k <= 8 else frame_b
    fade = motion.fade

    planes = []
    for plane in range(2):
        blended = weight_a * sum_a[plane] + weight_b * sum_b[plane]
        cosited = nearer.luma if plane == 0 else nearer.chroma
        planes.append(((FADE_ONE - fade) * blended + fade * 1024 * cosited + 8192) >> 14)
    return Frame(planes[0], planes[1])


def expected_output(descriptor, frame_a, frame_b, width, height, motion=None):
    """The frame shown for a descriptor: black without a source, A for a copy,
    otherwise the interpolation of A and B at k."""
    if not descriptor.has_a:
        return black_frame(width, height)
    if descriptor.copy:
        return Frame(frame_a.luma.copy(), frame_a.chroma.copy())
    return interpolate(frame_a, frame_b, descriptor.k, motion)
