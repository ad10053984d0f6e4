"""Rectification: grid layout, reach, bilinear sampler (integer and floating point)."""

import numpy as np

ONE = 16384
SPAN = 62


def grid_shape(width, height):
    """Nodes per grid row and grid rows."""
    return -(-width // 32) + 1, -(-height // 32) + 1


def grid_pitch(width):
    nx, _ = grid_shape(width, 1)
    return -(-4 * nx // 64) * 64


def grid_words(grid):
    """Node array (NY, NX, 2) of signed 12.4 (u, v) to 32-bit words."""
    grid = np.asarray(grid, dtype=np.int64)
    return ((grid[..., 0] & 0xFFFF) | ((grid[..., 1] & 0xFFFF) << 16)).astype(np.uint32)


def grid_from_words(words):
    words = np.asarray(words, dtype=np.int64)
    u = words & 0xFFFF
    v = (words >> 16) & 0xFFFF
    u = np.where(u >= 0x8000, u - 0x10000, u)
    v = np.where(v >= 0x8000, v - 0x10000, v)
    return np.stack([u, v], axis=-1)


def grid_memory(grid, base, width):
    """Memory words {byte address: word} holding a grid at base."""
    words = grid_words(grid)
    pitch = grid_pitch(width)
    memory = {}
    for j in range(words.shape[0]):
        for i in range(words.shape[1]):
            memory[base + j * pitch + 4 * i] = int(words[j, i])
    return memory


def grid_from_memory(memory, base, width, height):
    nx, ny = grid_shape(width, height)
    pitch = grid_pitch(width)
    words = np.zeros((ny, nx), dtype=np.int64)
    for j in range(ny):
        for i in range(nx):
            words[j, i] = memory.get(base + j * pitch + 4 * i, 0)
    return grid_from_words(words)


def identity_grid(width, height, shift_v=None):
    """Grid of the identity map, plus an optional per-node vertical shift in 1/16 pixel."""
    nx, ny = grid_shape(width, height)
    i, j = np.meshgrid(np.arange(nx), np.arange(ny))
    grid = np.stack([32 * 16 * i, 32 * 16 * j], axis=-1).astype(np.int64)
    if shift_v is not None:
        grid[..., 1] += np.asarray(shift_v, dtype=np.int64)
    return grid


def _ceil_div(a, b):
    return -((-a) // b)


def _node_columns(grid, width):
    """Vertically interpolated node columns Vn of every output row, in 1/16384 pixel."""
    grid = np.asarray(grid, dtype=np.int64)
    last_node = (width - 1) // 32 + 1
    y = np.arange(32 * (grid.shape[0] - 1))
    j, b = y // 32, y % 32
    v = grid[:, : last_node + 1, 1]
    return 32 * ((32 - b)[:, None] * v[j] + b[:, None] * v[j + 1])


def eye_reach(grid, width, height):
    """Reach of every output row for one eye (unclamped)."""
    return _ceil_div(_node_columns(grid, width)[:height], ONE).max(axis=1)


def eye_floor(grid, width, height):
    """Node floor m(y) of every output row for one eye, limited to the frame."""
    return np.clip((_node_columns(grid, width)[:height] // ONE).min(axis=1), 0, height - 1)


def write_bound(grid, width, height, identity_rows=(), newest=None):
    """B(y) = min(m(y), max(Rc(y) - 62, 0)) of one eye, the lowest source row that row y needs.

    Rows in identity_rows are underruns on the identity map, with floor and reach y.
    newest maps a late row to the newest grid row g of the frame, whose grid rows
    min(j, g) and min(j + 1, g) then give its floor and reach.
    """
    rows = np.arange(height)
    identity = np.zeros(height, dtype=bool)
    identity[list(identity_rows)] = True
    floor = eye_floor(grid, width, height)
    reach = eye_reach(grid, width, height)
    for row, newest_row in (newest or {}).items():
        band, offset = row // 32, row % 32
        pair = np.asarray(grid, dtype=np.int64)[[min(band, newest_row), min(band + 1, newest_row)]]
        last_node = (width - 1) // 32 + 1
        v = pair[:, : last_node + 1, 1]
        vn = 32 * ((32 - offset) * v[0] + offset * v[1])
        floor[row] = np.clip((vn // ONE).min(), 0, height - 1)
        reach[row] = _ceil_div(vn, ONE).max()
    floor = np.where(identity, rows, floor)
    reach = np.where(identity, rows, reach)
    newest_source = np.clip(reach, 0, height - 1)
    return np.minimum(floor, np.maximum(newest_source - SPAN, 0))


def source_coordinates(grid, width, height):
    """U and V of every output pixel, in 1/16384 pixel."""
    grid = np.asarray(grid, dtype=np.int64)
    x = np.arange(width)
    y = np.arange(height)
    i, a = (x // 32)[None, :], (x % 32)[None, :]
    j, b = (y // 32)[:, None], (y % 32)[:, None]
    coords = []
    for comp in range(2):
        g = grid[..., comp]
        coords.append((32 - a) * (32 - b) * g[j, i] + a * (32 - b) * g[j, i + 1]
                      + (32 - a) * b * g[j + 1, i] + a * b * g[j + 1, i + 1])
    return coords[0], coords[1]


def reads_right_to_left(u, v, reach, height):
    """Rows whose samples read their newest source row from right to left.

    Of the samples of row y with a nonzero weight on source row Rc(y), the first
    reads a column right of the last one's. Such a row can't stream behind its
    newest source row and is complete about W after it.
    """
    newest = np.clip(np.asarray(reach, dtype=np.int64), 0, height - 1)[:, None]
    v0, fv = v // ONE, v % ONE
    touch = (v0 == newest) | ((v0 + 1 == newest) & (fv > 0))
    flags = np.zeros(len(newest), dtype=bool)
    for row in range(len(newest)):
        columns = u[row][touch[row]]
        flags[row] = len(columns) > 1 and columns[0] > columns[-1]
    return flags


def limit_coordinates(u, v, reach, width, height):
    """Clamp flags and the limited coordinates.

    The span is counted back from the reach clamped to the frame, the newest
    row the cache can hold, so a grid reaching far below the frame never
    makes the sampler read past its last row.
    """
    newest = np.clip(np.asarray(reach, dtype=np.int64), 0, height - 1)
    oldest = (newest - SPAN)[:, None]
    flag = (u < 0) | (u > (width - 1) * ONE) | (v < 0) | (v > (height - 1) * ONE)
    flag |= (v // ONE) < oldest
    u = np.clip(u, 0, (width - 1) * ONE)
    v = np.clip(v, 0, (height - 1) * ONE)
    v = np.maximum(v, oldest * ONE)
    return u, v, flag


def _gather(image, rows, cols):
    height, width = image.shape
    # A zero-weight term reads no pixel, so clipping its index changes nothing.
    return image[np.clip(rows, 0, height - 1), np.clip(cols, 0, width - 1)].astype(np.int64)


def sample(image, u, v):
    """Bilinear sample with the single rounding of the specification."""
    u0, fu = u // ONE, u % ONE
    v0, fv = v // ONE, v % ONE
    total = ((ONE - fu) * (ONE - fv) * _gather(image, v0, u0)
             + fu * (ONE - fv) * _gather(image, v0, u0 + 1)
             + (ONE - fu) * fv * _gather(image, v0 + 1, u0)
             + fu * fv * _gather(image, v0 + 1, u0 + 1))
    return ((total + (1 << 27)) >> 28).astype(np.int32)


def sample_float(image, u, v):
    """Unrounded bilinear sample at the same coordinates."""
    u = np.asarray(u, dtype=np.float64) / ONE
    v = np.asarray(v, dtype=np.float64) / ONE
    u0 = np.floor(u).astype(np.int64)
    v0 = np.floor(v).astype(np.int64)
    fu, fv = u - u0, v - v0
    return ((1 - fu) * (1 - fv) * _gather(image, v0, u0) + fu * (1 - fv) * _gather(image, v0, u0 + 1)
            + (1 - fu) * fv * _gather(image, v0 + 1, u0) + fu * fv * _gather(image, v0 + 1, u0 + 1))


def _identity_masks(height, identity_rows, identity_rows_right):
    """Rows of each eye that take the identity map; the right eye follows the left by default."""
    masks = []
    for rows in (identity_rows, identity_rows if identity_rows_right is None else identity_rows_right):
        mask = np.zeros(height, dtype=bool)
        mask[list(rows)] = True
        masks.append(mask)
    return masks


def _eye_map(grid, width, height, identity, newest):
    """U, V and reach of one eye with its late rows.

    identity marks rows that take the identity map. newest maps a late row to
    the newest grid row g of the frame that had arrived, so that the row takes
    grid rows min(j, g) and min(j + 1, g) in place of j and j + 1.
    """
    u, v = source_coordinates(grid, width, height)
    reach = eye_reach(grid, width, height)
    for row, newest_row in newest.items():
        band, offset = row // 32, row % 32
        pair = np.asarray(grid)[[min(band, newest_row), min(band + 1, newest_row)]]
        pair_u, pair_v = source_coordinates(pair, width, 32)
        u[row], v[row] = pair_u[offset], pair_v[offset]
        reach[row] = eye_reach(pair, width, 32)[offset]
    rows = np.arange(height)
    ident_u, ident_v = np.meshgrid(np.arange(width) * ONE, rows * ONE)
    u = np.where(identity[:, None], ident_u, u)
    v = np.where(identity[:, None], ident_v, v)
    late = identity.copy()
    late[list(newest)] = True
    return u, v, np.where(identity, rows, reach), late


def rectify_pair(left, right, grid_left, grid_right, identity_rows=(), identity_rows_right=None,
                 newest_rows=({}, {})):
    """Rectified left and right images, left clamp flags and the reach r(y).

    Rows in identity_rows had no grid row in time: they use the identity map,
    with reach y on that eye, and are flagged. identity_rows_right, when
    given, lists the right eye's rows apart from the left eye's. newest_rows
    holds, per eye, the late rows that take the frame's newest grid row
    ({row: g}), which are flagged too.
    """
    height, width = left.shape
    masks = _identity_masks(height, identity_rows, identity_rows_right)
    eyes = [_eye_map(grid, width, height, identity, newest)
            for grid, identity, newest in zip((grid_left, grid_right), masks, newest_rows)]
    reach = np.maximum(eyes[0][2], eyes[1][2])

    images, flags = [], []
    for image, (u, v, _, late) in zip((left, right), eyes):
        u, v, flag = limit_coordinates(u, v, reach, width, height)
        flag |= late[:, None]
        images.append(sample(image, u, v))
        flags.append(flag)
    return images[0], images[1], flags[0], reach


def whole_rows(grid_left, grid_right, reach, width, height):
    """Rows that read their newest source row right to left on either eye, at the limited coordinates."""
    flags = np.zeros(height, dtype=bool)
    for grid in (grid_left, grid_right):
        u, v = source_coordinates(grid, width, height)
        u, v, _ = limit_coordinates(u, v, reach, width, height)
        flags |= reads_right_to_left(u, v, reach, height)
    return flags


def rectify_pair_float(left, right, grid_left, grid_right, identity_rows=(), identity_rows_right=None,
                       newest_rows=({}, {})):
    height, width = left.shape
    masks = _identity_masks(height, identity_rows, identity_rows_right)
    eyes = [_eye_map(grid, width, height, identity, newest)
            for grid, identity, newest in zip((grid_left, grid_right), masks, newest_rows)]
    reach = np.maximum(eyes[0][2], eyes[1][2])
    out = []
    for image, (u, v, _, _) in zip((left, right), eyes):
        u, v, _ = limit_coordinates(u, v, reach, width, height)
        out.append(sample_float(image, u, v))
    return out[0], out[1]
