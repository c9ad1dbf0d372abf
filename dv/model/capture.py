# ============================================================================
# capture.py : frame buffer layout, tiles and quarter copy
# ============================================================================

import itertools

import numpy as np

from video import pack_pixels, unpack_pixels, Frame

PAGE_BYTES = 4096
TILE_WIDTH = 32
TILE_HEIGHT = 8
TILE_ROW_BYTES = 80
TILE_BYTES = 640
TILES_PER_PAGE = 6
QUARTER_LINE_BYTES = 2048
BEAT_BYTES = 32
NO_PREVIOUS_DIFFERENCE = 2 ** 32 - 1


# ============================================================================
# Layout of the frame buffers in DRAM
# ============================================================================
class Layout:
    def __init__(self, width, height, num_buffers, fb_base, fb_stride,
                 qtr_base, qtr_stride):
        if width % 64 or not 64 <= width <= 3840:
            raise ValueError(f"width {width} is not a multiple of 64 in range")
        if height % 8 or not 16 <= height <= 2160:
            raise ValueError(f"height {height} is not a multiple of 8 in range")
        self.width = width
        self.height = height
        self.num_buffers = num_buffers
        self.fb_base = fb_base
        self.fb_stride = fb_stride
        self.qtr_base = qtr_base
        self.qtr_stride = qtr_stride

        self.tile_columns = width // TILE_WIDTH
        self.tile_rows = height // TILE_HEIGHT
        self.row_pages = -(-self.tile_columns // TILES_PER_PAGE)
        self.tile_region_bytes = self.tile_rows * self.row_pages * PAGE_BYTES
        self.quarter_lines = height // 2
        self.quarter_region_bytes = self.quarter_lines * QUARTER_LINE_BYTES
        self.tile_beats = TILE_BYTES // BEAT_BYTES
        self.quarter_beats = width // 64

        self.regions = []
        for buffer in range(num_buffers):
            self.regions.append((self.tile_base(buffer),
                                 self.tile_base(buffer) + self.tile_region_bytes,
                                 buffer, "tile"))
            self.regions.append((self.quarter_base(buffer),
                                 self.quarter_base(buffer) + self.quarter_region_bytes,
                                 buffer, "quarter"))
        ordered = sorted(self.regions)
        for first, second in zip(ordered, ordered[1:]):
            if first[1] > second[0]:
                raise ValueError(f"buffer regions overlap: {first[3]} {first[2]} "
                                 f"and {second[3]} {second[2]}")

    @classmethod
    def from_registers(cls, registers):
        size = registers["PIC_SIZE"]
        return cls(width=size & 0xFFF, height=(size >> 16) & 0xFFF,
                   num_buffers=registers["NUM_BUF"] & 0x1F,
                   fb_base=registers["FB_BASE"] & 0xFFFFFFF,
                   fb_stride=registers["FB_STRIDE"] & 0xFFFFF,
                   qtr_base=registers["QTR_BASE"] & 0xFFFFFFF,
                   qtr_stride=registers["QTR_STRIDE"] & 0xFFFFF)

    def tile_base(self, buffer):
        return (self.fb_base + buffer * self.fb_stride) * PAGE_BYTES

    def quarter_base(self, buffer):
        return (self.qtr_base + buffer * self.qtr_stride) * PAGE_BYTES

    def tile_address(self, buffer, column, row):
        page = row * self.row_pages + column // TILES_PER_PAGE
        return (self.tile_base(buffer) + page * PAGE_BYTES
                + (column % TILES_PER_PAGE) * TILE_BYTES)

    def quarter_address(self, buffer, line):
        return self.quarter_base(buffer) + QUARTER_LINE_BYTES * line

    def region_of(self, address):
        """Buffer and kind ("tile" or "quarter") of any byte address, or None
        outside every buffer."""
        for start, end, buffer, kind in self.regions:
            if start <= address < end:
                return buffer, kind
        return None

    def burst_of(self, address):
        """The burst that starts at a byte address: ("tile", buffer, column,
        row), ("quarter", buffer, line) or None."""
        region = self.region_of(address)
        if region is None:
            return None
        buffer, kind = region
        if kind == "tile":
            offset = address - self.tile_base(buffer)
            page, within = divmod(offset, PAGE_BYTES)
            slot, rest = divmod(within, TILE_BYTES)
            row, page_in_row = divmod(page, self.row_pages)
            column = page_in_row * TILES_PER_PAGE + slot
            if rest or slot >= TILES_PER_PAGE or column >= self.tile_columns:
                return None
            return ("tile", buffer, column, row)
        offset = address - self.quarter_base(buffer)
        line, rest = divmod(offset, QUARTER_LINE_BYTES)
        if rest:
            return None
        return ("quarter", buffer, line)

    def burst_beats(self, kind):
        return self.tile_beats if kind == "tile" else self.quarter_beats


LAYOUT_REGISTERS = ("FB_BASE", "FB_STRIDE", "QTR_BASE", "QTR_STRIDE")
LAYOUT_MASKS = {"FB_BASE": 0xFFFFFFF, "FB_STRIDE": 0xFFFFF, "QTR_BASE": 0xFFFFFFF,
                "QTR_STRIDE": 0xFFFFF}


def layout_key(registers):
    """The bases and strides of a register set, as a layout is named."""
    return tuple(registers[name] & LAYOUT_MASKS[name] for name in LAYOUT_REGISTERS)


def layout_name(key):
    return " ".join(f"{name} {value:#x}" for name, value in zip(LAYOUT_REGISTERS, key))


# ============================================================================
# Every layout of a run
# ============================================================================
class RunLayout:
    """The layouts that a run can have used, one for each combination of the
    bases and strides programmed in it. A captured frame stays in the layout
    it was written with. Wherever two layouts share an address it must
    belong to the same region of the same buffer, so that every address
    decodes one way."""

    def __init__(self, registers, values):
        keys = sorted(set(itertools.product(*(values[name] for name in LAYOUT_REGISTERS))))
        self.keys = keys
        self.layouts = [Layout.from_registers({**registers, **dict(zip(LAYOUT_REGISTERS, key))})
                        for key in keys]
        first = self.layouts[0]
        for name in ("width", "height", "num_buffers", "tile_columns", "tile_rows",
                     "row_pages", "quarter_lines", "tile_beats", "quarter_beats"):
            setattr(self, name, getattr(first, name))

        regions = sorted({region for layout in self.layouts for region in layout.regions})
        for index, first_region in enumerate(regions):
            for second_region in regions[index + 1:]:
                if second_region[0] >= first_region[1]:
                    break
                if first_region[2:] != second_region[2:]:
                    raise ValueError(f"{first_region[3]} {first_region[2]} at "
                                     f"{first_region[0]:#x} overlaps {second_region[3]} "
                                     f"{second_region[2]} of another layout")
                if first_region[0] != second_region[0]:
                    raise ValueError(f"{first_region[3]} {first_region[2]} starts at "
                                     f"{first_region[0]:#x} in one layout and at "
                                     f"{second_region[0]:#x} in another, which overlap")

    @classmethod
    def from_registers(cls, registers, values=None):
        """values maps each layout register to every value of the run."""
        values = {name: sorted({value & LAYOUT_MASKS[name]
                                for value in (values or {}).get(name, [registers[name]])})
                  for name in LAYOUT_REGISTERS}
        return cls(registers, values)

    @property
    def single(self):
        return len(self.layouts) == 1

    def index_of(self, registers):
        """Index of the layout that a register set programs."""
        return self.keys.index(layout_key(registers))

    def layouts_of(self, address):
        """Indexes of the layouts in which an address lies in a buffer."""
        return frozenset(index for index, layout in enumerate(self.layouts)
                         if layout.region_of(address) is not None)

    def region_of(self, address):
        for layout in self.layouts:
            region = layout.region_of(address)
            if region is not None:
                return region
        return None

    def burst_of(self, address):
        for layout in self.layouts:
            if layout.region_of(address) is not None:
                return layout.burst_of(address)
        return None

    def burst_beats(self, kind):
        return self.layouts[0].burst_beats(kind)

    def only(self):
        """The layout of a run that programs one."""
        if not self.single:
            raise ValueError("the run uses more than one layout, so an address needs its frame")
        return self.layouts[0]

    def tile_address(self, buffer, column, row):
        return self.only().tile_address(buffer, column, row)

    def quarter_address(self, buffer, line):
        return self.only().quarter_address(buffer, line)


# ============================================================================
# Tiles
# ============================================================================
def tile_bytes(frame):
    """Bytes of every tile, indexed [row, column, 640]."""
    rows = frame.height // TILE_HEIGHT
    columns = frame.width // TILE_WIDTH
    packed = pack_pixels(frame.luma, frame.chroma)
    packed = packed.reshape(rows, TILE_HEIGHT, columns, TILE_ROW_BYTES)
    return packed.transpose(0, 2, 1, 3).reshape(rows, columns, TILE_BYTES)


def frame_from_tiles(tiles):
    rows, columns, _ = tiles.shape
    packed = tiles.reshape(rows, columns, TILE_HEIGHT, TILE_ROW_BYTES)
    packed = packed.transpose(0, 2, 1, 3).reshape(rows * TILE_HEIGHT, -1)
    luma, chroma = unpack_pixels(packed)
    return Frame(luma, chroma)


# ============================================================================
# Quarter-resolution copy and frame difference
# ============================================================================
def quarter_copy(frame):
    y = frame.luma
    total = y[0::2, 0::2] + y[0::2, 1::2] + y[1::2, 0::2] + y[1::2, 1::2]
    # The rounded average of four samples at 1022 or 1023 is 256, which does
    # not fit the byte. The copy saturates there to 255 until the
    # specification rules on it.
    return np.minimum((total + 8) >> 4, 255)


def tile_signatures(quarter):
    rows = quarter.shape[0] // 4
    columns = quarter.shape[1] // 16
    return quarter.reshape(rows, 4, columns, 16).sum(axis=(1, 3))


def frame_difference(signatures, previous_signatures):
    if previous_signatures is None:
        return NO_PREVIOUS_DIFFERENCE
    return int(np.abs(signatures - previous_signatures).sum())


# ============================================================================
# Expected memory image of one captured frame
# ============================================================================
def capture_bursts(frame, layout, buffer):
    """Every burst capture writes for a frame, as {address: bytes}."""
    bursts = {}
    tiles = tile_bytes(frame)
    for row in range(layout.tile_rows):
        for column in range(layout.tile_columns):
            bursts[layout.tile_address(buffer, column, row)] = tiles[row, column].tobytes()
    quarter = quarter_copy(frame).astype(np.uint8)
    for line in range(layout.quarter_lines):
        bursts[layout.quarter_address(buffer, line)] = quarter[line].tobytes()
    return bursts
