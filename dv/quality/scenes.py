# ============================================================================
# scenes.py : quality clips rendered from ffmpeg sources
# ============================================================================

import hashlib
import os
import shlex
import subprocess
import sys
from dataclasses import dataclass, field

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))

from video import Frame, chroma_from_planes  # noqa: E402

PHASE_ONE = 16
BACKGROUND = 0
CANVAS_STEP_X = 128
CANVAS_STEP_Y = 64


# ============================================================================
# Clip entries
# ============================================================================
@dataclass
class Layer:
    graph: str
    width: int
    height: int
    x: int
    y: int
    step_x: int
    step_y: int


@dataclass
class Scene:
    name: str
    width: int
    height: int
    frames: int
    phases: list
    background: Layer
    objects: list = field(default_factory=list)
    short: bool = False
    warmup: int = 4
    supersample: int = 0


def read_entry(path):
    """A clip entry holds one key and its values per line:
    width, height, frames, phases (list of k), warmup (input frame pairs
    whose output frames are not scored),
    short (in the CI subset), source GRAPH (the background), pan VX VY
    (background motion per input frame), supersample N (camera-like
    rendering on N x N points per pixel), and any number of
    object W H X Y VX VY GRAPH (later objects in front)."""
    values = {"phases": "8", "warmup": "4", "pan": "0 0", "supersample": "0"}
    objects = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("#", 1)[0].strip()
            if not text:
                continue
            key, _, rest = text.partition(" ")
            rest = rest.strip()
            if key == "object":
                words = rest.split(None, 6)
                if len(words) != 7:
                    raise ValueError(f"{path}:{number}: object needs W H X Y VX VY GRAPH")
                objects.append(Layer(words[6], *(int(word) for word in words[:6])))
            elif key in ("width", "height", "frames", "phases", "warmup", "short",
                         "source", "pan", "supersample"):
                values[key] = rest
            else:
                raise ValueError(f"{path}:{number}: unknown key {key}")
    for key in ("width", "height", "frames", "source"):
        if key not in values:
            raise ValueError(f"{path} has no {key}")
    width, height, frames = int(values["width"]), int(values["height"]), int(values["frames"])
    step_x, step_y = (int(word) for word in values["pan"].split())
    background = Layer(values["source"], width, height, 0, 0, step_x, step_y)
    phases = [int(word) for word in values["phases"].split()]
    name = os.path.splitext(os.path.basename(path))[0]
    supersample = int(values["supersample"])
    if supersample < 0:
        raise ValueError(f"{path}: supersample must not be negative")
    return Scene(name, width, height, frames, phases, background, objects,
                 values.get("short", "no") == "yes", int(values["warmup"]), supersample)


# ============================================================================
# Textures
# ============================================================================
def render_source(graph, width, height, work):
    """One frame of an ffmpeg source at width x height, yuv444p10le, as
    (luma, cb, cr). The graph names that size {fine} and half of it {clip}."""
    for name, divisor in (("{fine}", 1), ("{clip}", 2)):
        graph = graph.replace(name, f"{width // divisor}x{height // divisor}")
    return tuple(plane.astype(np.int64) for plane in run_source(graph, width, height, work))


def render_supersampled(graph, width, height, factor, work):
    """The same for a camera-like clip: the graph names its size {super},
    which is factor times width x height. Planes stay 16-bit to save memory."""
    graph = graph.replace("{super}", f"{factor * width}x{factor * height}")
    return run_source(graph, factor * width, factor * height, work)


def run_source(graph, width, height, work):
    """Renders are kept in work under a hash of the command."""
    command = ["ffmpeg", "-nostdin", "-v", "error", "-f", "lavfi", "-i", graph,
               "-frames:v", "1", "-vf", f"scale={width}:{height}:flags=neighbor",
               "-pix_fmt", "yuv444p10le", "-f", "rawvideo"]
    key = hashlib.sha1(shlex.join(command).encode()).hexdigest()[:16]
    path = os.path.join(work, f"texture_{key}.yuv")
    size = width * height * 6
    if not (os.path.exists(path) and os.path.getsize(path) == size):
        os.makedirs(work, exist_ok=True)

        # Each process writes its own part file, because clips measured at
        # once can share a texture.
        part = f"{path}.{os.getpid()}.part"
        result = subprocess.run(command + ["-y", part], capture_output=True, text=True)
        if result.returncode:
            raise RuntimeError(f"ffmpeg failed on {graph}: {result.stderr.strip()}")
        os.replace(part, path)
    samples = np.fromfile(path, dtype="<u2")
    if samples.size != size // 2:
        raise RuntimeError(f"{path}: {samples.size} samples, expected {size // 2}")
    planes = samples.reshape(3, height, width)
    return planes[0], planes[1], planes[2]


# ============================================================================
# Rendering at any sixteenth of a frame
# ============================================================================
def box(plane):
    """Mean of 2x2 samples, rounded."""
    return (plane[0::2, 0::2] + plane[0::2, 1::2] + plane[1::2, 0::2]
            + plane[1::2, 1::2] + 2) >> 2


class Renderer:
    """Draws a scene on a grid of twice the clip's resolution and takes the
    2x2 mean, so a layer moving v pixels a frame moves 2v fine samples and
    every instant where 2v * k / 16 is whole is rendered exactly. Chroma is
    drawn at full fine resolution and taken at the even clip columns."""

    def __init__(self, scene, work):
        self.scene = scene
        layer = scene.background
        self.fine_w, self.fine_h = 2 * scene.width, 2 * scene.height
        if abs(layer.step_x) > CANVAS_STEP_X or abs(layer.step_y) > CANVAS_STEP_Y:
            raise ValueError(f"{scene.name}: pan beyond {CANVAS_STEP_X} x {CANVAS_STEP_Y}")

        # One canvas size for every speed keeps the texture scale. The window
        # starts off centre and passes the centre half way through the clip.
        reach_x, reach_y = 2 * CANVAS_STEP_X * scene.frames, 2 * CANVAS_STEP_Y * scene.frames
        self.start_x = reach_x // 2 + layer.step_x * scene.frames
        self.start_y = reach_y // 2 + layer.step_y * scene.frames
        self.background = render_source(layer.graph, self.fine_w + reach_x,
                                        self.fine_h + reach_y, work)
        self.objects = [render_source(o.graph, 2 * o.width, 2 * o.height, work)
                        for o in scene.objects]

    def fine_shift(self, step, time16):
        total = 2 * step * time16
        if total % PHASE_ONE:
            raise ValueError(f"{self.scene.name}: motion {step} at {time16}/16 of a frame "
                             "is not a whole fine sample")
        return total // PHASE_ONE

    def fine(self, time16):
        """Fine luma, Cb, Cr and layer index at time16 sixteenths of a frame."""
        layer = self.scene.background
        left = self.start_x - self.fine_shift(layer.step_x, time16)
        top = self.start_y - self.fine_shift(layer.step_y, time16)
        window = np.s_[top:top + self.fine_h, left:left + self.fine_w]
        luma, cb, cr = (plane[window].copy() for plane in self.background)
        index = np.full(luma.shape, BACKGROUND, dtype=np.int64)

        for number, (layer, texture) in enumerate(zip(self.scene.objects, self.objects), 1):
            x = 2 * layer.x + self.fine_shift(layer.step_x, time16)
            y = 2 * layer.y + self.fine_shift(layer.step_y, time16)
            height, width = texture[0].shape
            x0, y0 = max(x, 0), max(y, 0)
            x1, y1 = min(x + width, self.fine_w), min(y + height, self.fine_h)
            if x0 >= x1 or y0 >= y1:
                continue
            for plane, source in zip((luma, cb, cr), texture):
                plane[y0:y1, x0:x1] = source[y0 - y:y1 - y, x0 - x:x1 - x]
            index[y0:y1, x0:x1] = number
        return luma, cb, cr, index

    def frame(self, time16):
        luma, cb, cr, _ = self.fine(time16)
        return Frame(box(luma), chroma_from_planes(box(cb)[:, 0::2], box(cr)[:, 0::2]))

    def layers(self, time16):
        """Layer index of every clip pixel, taken from its top-left fine sample."""
        return self.fine(time16)[3][0::2, 0::2]

    def steps(self):
        """Motion per input frame of the background and of every object."""
        layers = [self.scene.background] + list(self.scene.objects)
        return np.array([(layer.step_x, layer.step_y) for layer in layers], dtype=np.int64)


# ============================================================================
# Camera-like rendering
# ============================================================================
def area_mean(plane, factor):
    """Mean of factor x factor samples, rounded."""
    height, width = plane.shape[0] // factor, plane.shape[1] // factor
    total = plane.reshape(height, factor, width, factor).sum(axis=(1, 3))
    count = factor * factor
    return (total + count // 2) // count


class CameraRenderer:
    """Draws a scene on factor x factor points per clip pixel from sources
    rendered at that density, and takes each pixel as the mean of its own
    points, as a sensor integrates over its pixel area. A layer moving v
    pixels a frame moves factor * v points, so an instant is exact whenever
    factor * v * k / 16 is whole. Chroma is averaged the same way and taken
    at the even clip columns."""

    def __init__(self, scene, work):
        self.scene = scene
        self.factor = factor = scene.supersample
        layer = scene.background
        if abs(layer.step_x) > CANVAS_STEP_X or abs(layer.step_y) > CANVAS_STEP_Y:
            raise ValueError(f"{scene.name}: pan beyond {CANVAS_STEP_X} x {CANVAS_STEP_Y}")

        # same canvas and window path as the point-rendered clips, in points
        reach_x, reach_y = CANVAS_STEP_X * scene.frames, CANVAS_STEP_Y * scene.frames
        self.start_x = factor * (reach_x + layer.step_x * scene.frames) // 2
        self.start_y = factor * (reach_y + layer.step_y * scene.frames) // 2
        self.background = render_supersampled(layer.graph, scene.width + reach_x,
                                              scene.height + reach_y, factor, work)
        self.objects = [render_supersampled(o.graph, o.width, o.height, factor, work)
                        for o in scene.objects]

    def shift(self, step, time16):
        total = self.factor * step * time16
        if total % PHASE_ONE:
            raise ValueError(f"{self.scene.name}: motion {step} at {time16}/16 of a frame "
                             "is not a whole point")
        return total // PHASE_ONE

    def points(self, time16):
        """Luma, Cb, Cr and layer index of every point at time16 sixteenths
        of a frame."""
        scene, factor = self.scene, self.factor
        width, height = factor * scene.width, factor * scene.height
        layer = scene.background
        left = self.start_x - self.shift(layer.step_x, time16)
        top = self.start_y - self.shift(layer.step_y, time16)
        window = np.s_[top:top + height, left:left + width]
        luma, cb, cr = (plane[window].astype(np.int64) for plane in self.background)
        index = np.full(luma.shape, BACKGROUND, dtype=np.int64)

        for number, (layer, texture) in enumerate(zip(scene.objects, self.objects), 1):
            x = factor * layer.x + self.shift(layer.step_x, time16)
            y = factor * layer.y + self.shift(layer.step_y, time16)
            texture_h, texture_w = texture[0].shape
            x0, y0 = max(x, 0), max(y, 0)
            x1, y1 = min(x + texture_w, width), min(y + texture_h, height)
            if x0 >= x1 or y0 >= y1:
                continue
            for plane, source in zip((luma, cb, cr), texture):
                plane[y0:y1, x0:x1] = source[y0 - y:y1 - y, x0 - x:x1 - x]
            index[y0:y1, x0:x1] = number
        return luma, cb, cr, index

    def frame(self, time16):
        luma, cb, cr, _ = self.points(time16)
        factor = self.factor
        return Frame(area_mean(luma, factor),
                     chroma_from_planes(area_mean(cb, factor)[:, 0::2],
                                        area_mean(cr, factor)[:, 0::2]))

    def layers(self, time16):
        """Layer index of every clip pixel, taken at its centre point."""
        centre = self.factor // 2
        return self.points(time16)[3][centre::self.factor, centre::self.factor]

    def steps(self):
        layers = [self.scene.background] + list(self.scene.objects)
        return np.array([(layer.step_x, layer.step_y) for layer in layers], dtype=np.int64)


def renderer_for(scene, work):
    if scene.supersample:
        return CameraRenderer(scene, work)
    return Renderer(scene, work)


def entry_path(name):
    """A clip entry by path, or by name in dv/tests/cases."""
    if os.path.exists(name):
        return name
    return os.path.join(HERE, "..", "tests", "cases", f"{name}.clip")


def quality_clip(name, work, count=None):
    """The input frames of a clip entry, for the testbench and the model.
    A count other than the entry's own also changes the canvas, so the
    frames then differ from those that the quality run measures."""
    scene = read_entry(entry_path(name))
    if count is not None:
        scene.frames = count
    renderer = renderer_for(scene, work)
    return [renderer.frame(PHASE_ONE * n) for n in range(scene.frames)]
