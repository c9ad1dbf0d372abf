# ============================================================================
# video.py : raw clip files and pixel packing
# ============================================================================

import numpy as np

BLACK_LUMA = 64
BLACK_CHROMA = 512


# ============================================================================
# Frames
# ============================================================================
class Frame:
    """One picture as the stream carries it: chroma[y, x] is Cb for even x and
    Cr for odd x, co-sited with the even luma sample."""

    def __init__(self, luma, chroma):
        self.luma = np.asarray(luma, dtype=np.int64)
        self.chroma = np.asarray(chroma, dtype=np.int64)
        if self.luma.shape != self.chroma.shape:
            raise ValueError("luma and chroma differ in size")

    @property
    def height(self):
        return self.luma.shape[0]

    @property
    def width(self):
        return self.luma.shape[1]

    def __eq__(self, other):
        return (np.array_equal(self.luma, other.luma)
                and np.array_equal(self.chroma, other.chroma))


def black_frame(width, height):
    return Frame(np.full((height, width), BLACK_LUMA),
                 np.full((height, width), BLACK_CHROMA))


def chroma_from_planes(cb, cr):
    height, half = cb.shape
    chroma = np.empty((height, 2 * half), dtype=np.int64)
    chroma[:, 0::2] = cb
    chroma[:, 1::2] = cr
    return chroma


def planes_from_chroma(chroma):
    return chroma[:, 0::2], chroma[:, 1::2]


# ============================================================================
# Raw clips, yuv422p10le
# ============================================================================
def frame_bytes(width, height):
    return width * height * 4


def frame_from_raw(raw, width, height):
    samples = np.frombuffer(raw, dtype="<u2").astype(np.int64)
    luma_size = width * height
    chroma_size = luma_size // 2
    luma = samples[:luma_size].reshape(height, width)
    cb = samples[luma_size:luma_size + chroma_size].reshape(height, width // 2)
    cr = samples[luma_size + chroma_size:].reshape(height, width // 2)
    return Frame(luma, chroma_from_planes(cb, cr))


def frame_to_raw(frame):
    cb, cr = planes_from_chroma(frame.chroma)
    planes = [frame.luma, cb, cr]
    return b"".join(np.ascontiguousarray(p, dtype="<u2").tobytes() for p in planes)


def read_clip(path, width, height):
    size = frame_bytes(width, height)
    with open(path, "rb") as handle:
        data = handle.read()
    if len(data) == 0 or len(data) % size:
        raise ValueError(f"{path}: {len(data)} bytes is not a whole number of "
                         f"{width}x{height} frames")
    return [frame_from_raw(data[i:i + size], width, height)
            for i in range(0, len(data), size)]


def write_clip(path, frames):
    with open(path, "wb") as handle:
        for frame in frames:
            handle.write(frame_to_raw(frame))


# ============================================================================
# Pixel packing
# ============================================================================
def pack_pixels(luma, chroma):
    """Packs rows of pixels as on the stream. Pixel p takes bits
    [20p+19:20p] of a little-endian bit string, luma in the low ten bits.
    The last axis must hold an even number of pixels."""
    value = (np.asarray(luma, dtype=np.uint64)
             | (np.asarray(chroma, dtype=np.uint64) << np.uint64(10)))
    pairs = value[..., 0::2] | (value[..., 1::2] << np.uint64(20))
    shifts = np.uint64(8) * np.arange(5, dtype=np.uint64)
    octets = (pairs[..., None] >> shifts) & np.uint64(0xFF)
    return octets.reshape(*value.shape[:-1], -1).astype(np.uint8)


def unpack_pixels(octets):
    octets = np.asarray(octets, dtype=np.uint64)
    grouped = octets.reshape(*octets.shape[:-1], -1, 5)
    shifts = np.uint64(8) * np.arange(5, dtype=np.uint64)
    pairs = np.bitwise_or.reduce(grouped << shifts, axis=-1)
    value = np.empty((*pairs.shape[:-1], pairs.shape[-1] * 2), dtype=np.uint64)
    value[..., 0::2] = pairs & np.uint64(0xFFFFF)
    value[..., 1::2] = pairs >> np.uint64(20)
    luma = (value & np.uint64(0x3FF)).astype(np.int64)
    chroma = (value >> np.uint64(10)).astype(np.int64)
    return luma, chroma
