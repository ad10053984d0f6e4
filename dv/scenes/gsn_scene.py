"""Synthetic stereo scenes with ground truth, made from a seed."""

from dataclasses import dataclass, field

import numpy as np

from model import gsn_rect

MARGIN = 8


@dataclass
class Layer:
    """A textured surface. A plane covers the frame; a step covers a rectangle at one disparity."""
    disparity: float
    slope_x: float = 0.0
    slope_y: float = 0.0
    rect: tuple = None            # (x0, x1, y0, y1) in the left view, end exclusive
    texture: np.ndarray = None

    def disparity_at(self, x, y):
        return self.disparity + self.slope_x * x + self.slope_y * y


@dataclass
class Scene:
    left: np.ndarray              # source luma in 0..1
    right: np.ndarray
    truth: np.ndarray             # disparity in pixels of the rectified left view
    occluded: np.ndarray
    right_shift: np.ndarray       # vertical misalignment of the right eye per column, rows
    layers: list = field(default_factory=list)


def smooth_noise(rng, height, width, sigma=1.0, contrast=0.35):
    noise = rng.standard_normal((height, width))
    if sigma > 0:
        radius = int(3 * sigma + 0.5)
        taps = np.exp(-0.5 * (np.arange(-radius, radius + 1) / sigma) ** 2)
        taps /= taps.sum()
        padded = np.pad(noise, radius, mode="wrap")
        noise = np.apply_along_axis(lambda row: np.convolve(row, taps, mode="valid"), 1, padded)
        noise = np.apply_along_axis(lambda column: np.convolve(column, taps, mode="valid"), 0, noise)
    noise /= max(noise.std(), 1e-9)
    return np.clip(0.5 + contrast * noise / 3.0, 0.0, 1.0)


def _bilinear(texture, xs, ys):
    """Texture sampled at continuous coordinates (x, y), origin at (-MARGIN, -MARGIN)."""
    height, width = texture.shape
    xs = np.clip(np.asarray(xs, dtype=np.float64) + MARGIN, 0, width - 1.000001)
    ys = np.clip(np.asarray(ys, dtype=np.float64) + MARGIN, 0, height - 1.000001)
    x0 = np.floor(xs).astype(int)
    y0 = np.floor(ys).astype(int)
    fx, fy = xs - x0, ys - y0
    return ((1 - fx) * (1 - fy) * texture[y0, x0] + fx * (1 - fy) * texture[y0, x0 + 1]
            + (1 - fx) * fy * texture[y0 + 1, x0] + fx * fy * texture[y0 + 1, x0 + 1])


class SceneBuilder:
    """Layers in front of a background plane, rendered into both eyes."""

    def __init__(self, width, height, seed=0, sigma=1.0, contrast=0.35, noise_lsb=0.0,
                 max_disparity=256):
        self.width = width
        self.max_disparity = max_disparity
        self.height = height
        self.rng = np.random.default_rng(seed)
        self.sigma = sigma
        self.contrast = contrast
        self.noise_lsb = noise_lsb
        self.layers = []

    def _texture(self, flat):
        height = self.height + 2 * MARGIN
        width = self.width + 2 * MARGIN + int(self.max_disparity)
        if flat is not None:
            return np.full((height, width), float(flat))
        return smooth_noise(self.rng, height, width, self.sigma, self.contrast)

    def plane(self, disparity, slope_x=0.0, slope_y=0.0, flat=None):
        self.layers.append(Layer(disparity, slope_x, slope_y, None, self._texture(flat)))
        return self

    def step(self, disparity, x0, x1, y0, y1, flat=None):
        self.layers.append(Layer(disparity, 0.0, 0.0, (x0, x1, y0, y1), self._texture(flat)))
        return self

    def _front(self, x, y, view_x_offset):
        """Index of the front layer at left-view or right-view points."""
        front = np.full(np.shape(x), -1)
        best = np.full(np.shape(x), -np.inf)
        for index, layer in enumerate(self.layers):
            if layer.rect is None:
                if view_x_offset:
                    # right view: solve x = xr + d(x, y) for the left-view x
                    xl = (x + layer.disparity + layer.slope_y * y) / (1.0 - layer.slope_x)
                else:
                    xl = x
                covered = np.ones(np.shape(x), dtype=bool)
            else:
                xl = x + layer.disparity if view_x_offset else x
                x0, x1, y0, y1 = layer.rect
                covered = (xl >= x0) & (xl < x1) & (y >= y0) & (y < y1)
            depth = layer.disparity_at(xl, y)
            take = covered & (depth > best)
            front = np.where(take, index, front)
            best = np.where(take, depth, best)
        return front

    def _render(self, x, y, right):
        front = self._front(x, y, right)
        image = np.zeros(np.shape(x))
        for index, layer in enumerate(self.layers):
            mask = front == index
            if not mask.any():
                continue
            if right:
                if layer.rect is None:
                    xl = (x + layer.disparity + layer.slope_y * y) / (1.0 - layer.slope_x)
                else:
                    xl = x + layer.disparity
            else:
                xl = x
            image = np.where(mask, _bilinear(layer.texture, xl, y), image)
        return image

    def build(self, right_shift=None):
        """Render both eyes; right_shift (rows, per column or scalar) misaligns the right eye."""
        if not self.layers:
            raise ValueError("a scene needs at least one layer")
        height, width = self.height, self.width
        ys, xs = np.mgrid[0:height, 0:width].astype(np.float64)
        shift = np.zeros(width) if right_shift is None else np.broadcast_to(
            np.asarray(right_shift, dtype=np.float64), (width,)).copy()

        left = self._render(xs, ys, right=False)
        # source row ys of the right eye shows rectified row ys - shift
        right = self._render(xs, ys - shift[None, :], right=True)

        front = self._front(xs, ys, False)
        truth = np.zeros((height, width))
        for index, layer in enumerate(self.layers):
            truth = np.where(front == index, layer.disparity_at(xs, ys), truth)
        xr = xs - truth
        seen = self._front(xr, ys, True) == front
        # A misaligned right eye never saw the rectified rows it shifts out of its sensor.
        source_row = ys + shift[None, :]
        occluded = (xr < 0) | ~seen | (source_row < 0) | (source_row > height - 1)

        if self.noise_lsb:
            left = left + self.rng.normal(0, self.noise_lsb / 4095.0, left.shape)
            right = right + self.rng.normal(0, self.noise_lsb / 4095.0, right.shape)
        return Scene(np.clip(left, 0, 1), np.clip(right, 0, 1), truth, occluded, shift,
                     list(self.layers))


def quantize(image, input_bits, rng=None, garbage=False):
    """Luma in 0..1 to tdata with input_bits significant bits; garbage fills the bits above."""
    top = (1 << input_bits) - 1
    values = np.clip(np.rint(np.asarray(image) * top), 0, top).astype(np.int64)
    if garbage and input_bits < 16:
        rng = rng or np.random.default_rng(0)
        values |= rng.integers(0, 1 << (16 - input_bits), values.shape) << input_bits
    return values


def misalignment(width, height, node_shift_rows):
    """Grids that undo a vertical misalignment of the right eye.

    node_shift_rows gives the shift in rows at every grid column (32i); it is
    rounded to 1/16 row. Returns the identity left grid, the right grid and the
    per-column shift that the right grid applies, for rendering the scene.
    """
    nx, ny = gsn_rect.grid_shape(width, height)
    node_shift = np.rint(np.broadcast_to(np.asarray(node_shift_rows, dtype=np.float64), (nx,)) * 16)
    left = gsn_rect.identity_grid(width, height)
    right = gsn_rect.identity_grid(width, height, np.broadcast_to(node_shift[None, :], (ny, nx)))
    shift = np.interp(np.arange(width), np.arange(nx) * 32, node_shift / 16.0)
    return left, right, shift


# Requirement scenes
REQUIREMENT_SCENES = ("plane", "slanted", "steps")
MISALIGNMENT_ROWS = (1.0, 4.0)


def requirement_scene(kind, width, height, num_disp, seed=1, misaligned=False):
    """A scene of the quality requirements, sized for one build.

    With misaligned set the right eye sits 1 to 4 rows low, more towards the
    right edge, and the grids that undo it come back with the scene. Returns
    (scene, grids) where grids is None or (left grid, right grid).
    """
    builder = SceneBuilder(width, height, seed=seed, max_disparity=num_disp + 16)
    if kind == "plane":
        builder.plane(0.3 * num_disp + 0.25)
    elif kind == "slanted":
        builder.plane(1.5, slope_x=(num_disp - 8) / width, slope_y=4.0 / height)
    elif kind == "steps":
        builder.plane(2.5)
        builder.step(num_disp // 2 + 0.5, width // 6, width // 2, height // 16, height - height // 16)
        builder.step(num_disp - 3, width // 2, width - width // 6, height // 3, height)
    else:
        raise ValueError(f"unknown scene {kind}")

    if not misaligned:
        return builder.build(), None
    nx, _ = gsn_rect.grid_shape(width, height)
    low, high = MISALIGNMENT_ROWS
    grid_left, grid_right, shift = misalignment(width, height, np.linspace(low, high, nx))
    return builder.build(right_shift=shift), (grid_left, grid_right)
