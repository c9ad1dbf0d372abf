#!/usr/bin/env python3
# ============================================================================
# make_clip.py : test clips from ffmpeg sources or NumPy
# ============================================================================

import argparse
import os
import shlex
import subprocess
import sys

import numpy as np

from video import Frame, chroma_from_planes, frame_bytes, write_clip

LUMA_RANGE = (64, 940)
CHROMA_RANGE = (64, 960)


# ============================================================================
# Synthetic clips
# ============================================================================
def flat_clip(width, height, count, luma, cb, cr):
    chroma = np.empty((height, width), dtype=np.int64)
    chroma[:, 0::2] = cb
    chroma[:, 1::2] = cr
    frame = Frame(np.full((height, width), luma), chroma)
    return [frame] * count


def line_clip(width, height, count, start, step, background=64, level=940):
    frames = []
    for index in range(count):
        luma = np.full((height, width), background)
        column = start + step * index
        if 0 <= column < width:
            luma[:, column] = level
        frames.append(Frame(luma, np.full((height, width), 512)))
    return frames


def random_texture(generator, height, width):
    luma = generator.integers(LUMA_RANGE[0], LUMA_RANGE[1] + 1, (height, width))
    cb = generator.integers(CHROMA_RANGE[0], CHROMA_RANGE[1] + 1, (height, width))
    cr = generator.integers(CHROMA_RANGE[0], CHROMA_RANGE[1] + 1, (height, width))
    return luma, cb, cr


def texture_window(luma, cb, cr, left, top, width, height):
    """The frame seen through a window of a full-width texture, with chroma
    taken on the chroma grid."""
    window = np.s_[top:top + height, left:left + width]
    return Frame(luma[window], chroma_from_planes(cb[window][:, 0::2], cr[window][:, 0::2]))


def pan_clip(width, height, count, step_x, step_y, seed):
    """Frame n shows the texture moved by n * (step_x, step_y). Chroma is
    rendered at full width and then taken on the chroma grid, so odd steps
    move it as a real pan would."""
    generator = np.random.default_rng(seed)
    span_x, span_y = abs(step_x) * count, abs(step_y) * count
    luma, cb, cr = random_texture(generator, height + span_y, width + span_x)
    origin_x = span_x if step_x > 0 else 0
    origin_y = span_y if step_y > 0 else 0
    return [texture_window(luma, cb, cr, origin_x - index * step_x, origin_y - index * step_y,
                           width, height) for index in range(count)]


def walk_clip(width, height, count, reach, seed):
    """A pan whose vector changes from each frame to the next. Every vector
    has even components of at most reach pixels and differs from the one
    before it, so no two consecutive pairs of frames share a vector field."""
    generator = np.random.default_rng(seed)
    choices = np.arange(-(reach // 2), reach // 2 + 1) * 2
    steps = [(0, 0)]
    while len(steps) < count:
        step = (int(generator.choice(choices)), int(generator.choice(choices)))
        if step not in ((0, 0), steps[-1]):
            steps.append(step)
    places = np.cumsum(steps, axis=0)
    low, high = places.min(axis=0), places.max(axis=0)
    span_x, span_y = int(high[0] - low[0]), int(high[1] - low[1])
    luma, cb, cr = random_texture(generator, height + span_y, width + span_x)
    return [texture_window(luma, cb, cr, int(high[0] - place_x), int(high[1] - place_y), width,
                           height) for place_x, place_y in places]


def ramp_clip(width, height, count, step_x, step_y, seed, ramp):
    """A pan that speeds up evenly over ramp frames to (step_x, step_y) per
    frame and then holds that speed. The texture is smoothed over 9 pixels so
    that the estimator can follow the speed as it grows."""
    generator = np.random.default_rng(seed)
    speeds = [(step_x * min(index, ramp) // ramp, step_y * min(index, ramp) // ramp)
              for index in range(count)]
    places = np.cumsum(speeds, axis=0)
    span_x, span_y = abs(int(places[-1][0])), abs(int(places[-1][1]))
    luma, cb, cr = (smooth(plane) for plane in
                    random_texture(generator, height + span_y, width + span_x))
    frames = []
    for place_x, place_y in places:
        left = span_x - place_x if step_x > 0 else -place_x
        top = span_y - place_y if step_y > 0 else -place_y
        frames.append(texture_window(luma, cb, cr, left, top, width, height))
    return frames


def smooth(plane, radius=4):
    """Box filter over 2 * radius + 1 samples each way, stretched back to the
    video range."""
    size = 2 * radius + 1
    total = np.cumsum(np.pad(plane, radius, mode="edge"), axis=0)
    total = np.vstack([total[size - 1:size], total[size:] - total[:-size]])
    total = np.cumsum(total, axis=1)
    total = np.hstack([total[:, size - 1:size], total[:, size:] - total[:, :-size]])
    mean = total / (size * size)
    spread = mean.std() or 1.0
    return np.clip(np.rint((mean - mean.mean()) * 300 / spread + 500), 64, 940).astype(np.int64)


def crossing_clip(width, height, count, step, seed):
    """Two textured squares cross over a still textured background, one
    moving right and the lower one left, so each covers and uncovers."""
    generator = np.random.default_rng(seed)
    background, cb, cr = random_texture(generator, height, width)
    size = height // 2
    objects = [random_texture(generator, size, size) for _ in range(2)]
    frames = []
    for index in range(count):
        luma = background.copy()
        chroma = np.empty((height, width), dtype=np.int64)
        chroma[:, 0::2] = cb[:, 0::2]
        chroma[:, 1::2] = cr[:, 0::2]
        places = ((width // 4 - size // 2 + step * index, height // 4 - size // 4),
                  (3 * width // 4 - size // 2 - step * index, height // 4 + size // 4))
        for (left, top), (object_luma, object_cb, object_cr) in zip(places, objects):
            for row in range(size):
                y = top + row
                if not 0 <= y < height:
                    continue
                for column in range(size):
                    x = left + column
                    if 0 <= x < width:
                        luma[y, x] = object_luma[row, column]
                        chroma[y, x] = (object_cb if x % 2 == 0 else object_cr)[row, column]
        frames.append(Frame(luma, chroma))
    return frames


def cut_clip(width, height, count, step_x, step_y, seed, cut):
    """A dark pan that cuts to a bright one at frame cut. The brightness step
    keeps the frame difference of the cut well above that of the pan."""
    first = pan_clip(width, height, count, step_x, step_y, seed)
    second = pan_clip(width, height, count, step_x, step_y, seed + 1)
    dark = [Frame(64 + (f.luma - 64) // 3, f.chroma) for f in first[:cut]]
    bright = [Frame(600 + (f.luma - 64) // 3, f.chroma) for f in second[cut:count]]
    return dark + bright


def film_clip(width, height, count, step_x, step_y, seed, pattern):
    """Film frames of a pan, each repeated as the digits of pattern say in
    turn (32 for 3:2, 22 for 2:2). A digit 0 drops a film frame and a digit
    above 3 holds one longer, which breaks the cadence there."""
    repeats = [int(digit) for digit in str(pattern)]
    film = pan_clip(width, height, count, step_x, step_y, seed)
    frames = []
    index = 0
    while len(frames) < count:
        frames.extend([film[index % len(film)]] * repeats[index % len(repeats)])
        index += 1
    return frames[:count]


def paper_clip(width, height, count):
    """The two-object example of Castagno, Haavisto and Ramponi, frames A
    and B in turn. A black object with a shade on its trailing edge moves 3
    pixels right and a white one, as bright as the background, 2 left."""
    frames = []
    for shade, black in ((3, range(4, 12)), (6, range(7, 10))):
        row = np.full(width, 1000)
        row[shade] = 500
        row[list(black)] = 0
        frames.append(Frame(np.tile(row, (height, 1)), np.full((height, width), 512)))
    return [frames[index % 2] for index in range(count)]


def noise_clip(width, height, count, seed):
    generator = np.random.default_rng(seed)
    frames = []
    for _ in range(count):
        luma, cb, _ = random_texture(generator, height, width)
        frames.append(Frame(luma, cb))
    return frames


# ============================================================================
# ffmpeg sources
# ============================================================================
def lavfi_clip(width, height, count, graph, output):
    graph = graph.replace("{width}", str(width)).replace("{height}", str(height))
    graph = graph.replace("{frames}", str(count))
    command = ["ffmpeg", "-nostdin", "-v", "error", "-f", "lavfi", "-i", graph,
               "-frames:v", str(count), "-pix_fmt", "yuv422p10le", "-f", "rawvideo",
               "-y", output]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode:
        raise ValueError(f"ffmpeg failed: {result.stderr.strip()}")
    size = os.path.getsize(output)
    if size != count * frame_bytes(width, height):
        raise ValueError(f"ffmpeg wrote {size} bytes, {count} frames of {width}x{height} "
                         f"need {count * frame_bytes(width, height)}")


# ============================================================================
# Quality clip entries
# ============================================================================
def quality_entry_clip(width, height, count, name, output):
    """The input frames of a quality clip entry (dv/tests/cases/NAME.clip),
    rendered as the quality measurement renders them. The entry must have the
    case's picture size and frame count, or its frames would differ from the
    measured ones."""
    sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..",
                                    "quality"))
    from scenes import entry_path, quality_clip, read_entry

    scene = read_entry(entry_path(name))
    if (scene.width, scene.height, scene.frames) != (width, height, count):
        raise ValueError(f"clip entry {name} is {scene.width}x{scene.height} with "
                         f"{scene.frames} frames, the case asks for {width}x{height} "
                         f"with {count}")
    work = os.path.join(os.path.dirname(os.path.abspath(output)), "textures")
    write_clip(output, quality_clip(name, work))


# ============================================================================
# Command line
# ============================================================================
GENERATORS = {
    "flat": (flat_clip, 3, 3),
    "line": (line_clip, 2, 4),
    "pan": (pan_clip, 3, 3),
    "noise": (noise_clip, 1, 1),
    "cross": (crossing_clip, 2, 2),
    "cut": (cut_clip, 4, 4),
    "film": (film_clip, 4, 4),
    "paper": (paper_clip, 0, 0),
    "ramp": (ramp_clip, 4, 4),
    "walk": (walk_clip, 2, 2),
}


def make_clip(width, height, count, words, output):
    if not words:
        raise ValueError("no clip given")
    kind, arguments = words[0], words[1:]
    if kind == "lavfi":
        lavfi_clip(width, height, count, " ".join(arguments), output)
        return
    if kind == "quality":
        if len(arguments) != 1:
            raise ValueError("clip quality takes the name of one clip entry")
        quality_entry_clip(width, height, count, arguments[0], output)
        return
    if kind not in GENERATORS:
        raise ValueError(f"unknown clip kind {kind}")
    function, fewest, most = GENERATORS[kind]
    if not fewest <= len(arguments) <= most:
        raise ValueError(f"clip {kind} takes {fewest} to {most} values")
    write_clip(output, function(width, height, count, *(int(text) for text in arguments)))


def read_case(path):
    settings = {}
    with open(path) as handle:
        for line in handle:
            text = line.split("#", 1)[0].strip()
            if text:
                key, _, value = text.partition(" ")
                settings[key] = value.strip()
    for key in ("width", "height", "frames", "clip"):
        if key not in settings:
            raise ValueError(f"{path} has no {key}")
    return (int(settings["width"]), int(settings["height"]), int(settings["frames"]),
            shlex.split(settings["clip"]))


def main():
    parser = argparse.ArgumentParser(description="Write a yuv422p10le test clip.")
    parser.add_argument("--case", help="case file giving width, height, frames and clip")
    parser.add_argument("--width", type=int)
    parser.add_argument("--height", type=int)
    parser.add_argument("--frames", type=int)
    parser.add_argument("--out", required=True)
    parser.add_argument("clip", nargs=argparse.REMAINDER)
    options = parser.parse_args()
    partial = options.out + ".partial"
    try:
        if options.case:
            width, height, count, words = read_case(options.case)
        else:
            if None in (options.width, options.height, options.frames):
                raise ValueError("give --case or --width, --height and --frames")
            width, height, count, words = (options.width, options.height,
                                           options.frames, options.clip)
        if width % 64 or height % 8 or count < 1:
            raise ValueError(f"{width}x{height}, {count} frames is not a valid picture")
        os.makedirs(os.path.dirname(os.path.abspath(options.out)), exist_ok=True)
        make_clip(width, height, count, words, partial)
        os.replace(partial, options.out)
    except (ValueError, OSError) as error:
        if os.path.exists(partial):
            os.remove(partial)
        print(f"make_clip: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
