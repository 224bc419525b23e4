from __future__ import annotations

import numpy as np

from amb_ra import FaultMap, Shape, failing_addresses

# CONFIGURATIONS
# Shapes follow the default and spare-sweep builds. Each (R, C) runs ESP and RM on the same maps.
# Collar 6 (2/2) and collar 10 (0/2) keep their row scramble.
SPARE_SHAPES = (
    ("r1c1", dict(depth=512, width=64, mux=4, spare_rows=1, spare_cols=1), 0x1101),
    ("r2c1", dict(depth=2048, width=39, mux=4, spare_rows=2, spare_cols=1), 0x2101),
    ("r2c2", dict(depth=1024, width=72, mux=4, spare_rows=2, spare_cols=2, scramble_bits=4,
                  perm=(1, 0, 2, 3), invert=0b0100), 0x2202),
    ("r4c4", dict(depth=4096, width=72, mux=8, spare_rows=4, spare_cols=4), 0x4404),
    ("r0c2", dict(depth=256, width=32, mux=2, spare_rows=0, spare_cols=2, scramble_bits=3,
                  perm=(1, 0, 2), invert=0b001), 0x0202),
    ("r4c0", dict(depth=1024, width=40, mux=4, spare_rows=4, spare_cols=0), 0x4004),
    ("r0c4", dict(depth=320, width=20, mux=2, spare_rows=0, spare_cols=4), 0x0404),
    ("r3c3", dict(depth=512, width=24, mux=2, spare_rows=3, spare_cols=3), 0x3303),
)
WORD_SHAPES = (
    ("w640x32", dict(depth=640, width=32, mux=2, spare_words=8, scheme="WORD"), 0x6408),
    ("w128x64", dict(depth=128, width=64, mux=1, spare_words=8, scheme="WORD"), 0x1288),
)


def lanes():
    """Every (lane name, shape, seed) the bench runs: ESP and RM per spare shape, then WORD."""
    result = []
    for name, fields, seed in SPARE_SHAPES:
        for scheme in ("ESP", "RM"):
            result.append((f"{name}_{scheme.lower()}", Shape(name=name, scheme=scheme, **fields),
                           seed))
    for name, fields, seed in WORD_SHAPES:
        result.append((name, Shape(name=name, **fields), seed))
    return result


# DEFECTS
# A defect is a set of physical cells (row, column) with column = io x mux + select. Spare-row
# defects land in the spare-row macro, whose rows follow the main rows.
def _cells(shape: Shape, rows, columns) -> np.ndarray:
    rows = np.asarray(rows, dtype=np.int64)
    columns = np.asarray(columns, dtype=np.int64)
    return np.stack([rows, columns % shape.mux, columns // shape.mux], axis=1)


def _place_row(shape: Shape, rng: np.random.Generator, spare_share: float) -> int:
    if shape.spare_rows and rng.random() < spare_share:
        return shape.rows + int(rng.integers(shape.spare_rows))
    return int(rng.integers(shape.rows))


def _defect(shape: Shape, rng: np.random.Generator, kind: str, spare_share: float) -> np.ndarray:
    columns = shape.io_width * shape.mux
    row = _place_row(shape, rng, spare_share)
    column = int(rng.integers(columns))
    in_spare = row >= shape.rows
    top = shape.raw_rows if in_spare else shape.rows
    bottom = shape.rows if in_spare else 0
    if kind == "cell":
        return _cells(shape, [row], [column])
    if kind == "cluster2x2":
        rows = np.clip([row, row, row + 1, row + 1], bottom, top - 1)
        cols = np.clip([column, column + 1, column, column + 1], 0, columns - 1)
        return _cells(shape, rows, cols)
    if kind == "cluster":
        height, width = int(rng.integers(2, 4)), int(rng.integers(2, 4))
        rows, cols = np.meshgrid(np.arange(row, row + height), np.arange(column, column + width))
        keep = rng.random(rows.size) < 0.6
        keep[0] = True
        rows = np.clip(rows.ravel()[keep], bottom, top - 1)
        cols = np.clip(cols.ravel()[keep], 0, columns - 1)
        return _cells(shape, rows, cols)
    if kind == "row_line":
        length = int(rng.integers(3, 17))
        cols = np.arange(column, min(column + length, columns))
        return _cells(shape, np.full(len(cols), row), cols)
    if kind == "column_line":
        length = int(rng.integers(3, 25))
        rows = np.arange(row, min(row + length, top))
        return _cells(shape, rows, np.full(len(rows), column))
    if kind == "word_line":
        return _cells(shape, np.full(columns, row), np.arange(columns))
    if kind == "bit_line":
        # The main macro's bit line runs through every main row
        rows = np.arange(shape.rows)
        return _cells(shape, rows, np.full(len(rows), column))
    raise ValueError(kind)


# Defect mixes of clustered maps
CLUSTER_KINDS = ("cell", "cluster2x2", "cluster", "row_line", "column_line", "word_line",
                 "bit_line")
CLUSTER_WEIGHTS = np.array([0.30, 0.16, 0.12, 0.12, 0.12, 0.10, 0.08])
WORD_CLUSTER_WEIGHTS = np.array([0.46, 0.20, 0.12, 0.10, 0.04, 0.07, 0.01])


def _defect_count(shape: Shape, rng: np.random.Generator, clustered: bool) -> int:
    """Defects per map, spread around the point where half the maps are repairable."""
    if shape.scheme == "WORD":
        centre = (3.5 if shape.mux > 1 else 4.5) if clustered else 8.5
    elif clustered:
        spares = shape.spare_rows + shape.spare_cols
        centre = 1.0 + 0.55 * spares + 0.15 * shape.spare_rows * shape.spare_cols
    else:
        centre = shape.spare_rows + shape.spare_cols + 0.5 + 0.02 * shape.spare_cols * shape.mux
    return max(1, int(round(rng.normal(centre, 0.2 * centre + 1.0))))


def make_map(shape: Shape, rng: np.random.Generator, clustered: bool) -> FaultMap:
    spare_share = 0.12 if rng.random() < 0.3 else 0.0
    parts = []
    weights = WORD_CLUSTER_WEIGHTS if shape.scheme == "WORD" else CLUSTER_WEIGHTS
    for _ in range(_defect_count(shape, rng, clustered)):
        if clustered:
            kind = CLUSTER_KINDS[int(rng.choice(len(CLUSTER_KINDS), p=weights))]
        else:
            kind = "cell"
        parts.append(_defect(shape, rng, kind, spare_share))
    # Scattered maps may also draw a cell of a spare IO or a spare row on purpose
    if not clustered and shape.spare_cols and rng.random() < 0.2:
        row = int(rng.integers(shape.raw_rows))
        parts.append(np.array([[row, int(rng.integers(shape.mux)),
                                shape.width + int(rng.integers(shape.spare_cols))]]))
    cells = np.concatenate(parts) if parts else np.zeros((0, 3), dtype=np.int64)
    fault_map = FaultMap(shape, "clustered" if clustered else "scattered", cells)
    # Stuck-at 0, stuck-at 1, or failing both ways
    fault_map.polarity = rng.choice(np.array([1, 2, 3], dtype=np.int8), size=len(fault_map.cells),
                                    p=[0.4, 0.4, 0.2])
    return fault_map


def make_maps(shape: Shape, seed: int, count: int) -> list:
    """count maps, clustered and scattered alternately, from one seed."""
    rng = np.random.Generator(np.random.PCG64(seed))
    return [make_map(shape, rng, clustered=(index % 2 == 0)) for index in range(count)]


# BENCH FILES
# Per map: "M index kind addresses", then one "A address bits0 bits1" line per failing raw
# address in up order (hex; bits0 fail when reading 0, bits1 when reading 1). Ends with "E".
def write_map_file(path, maps: list) -> None:
    with open(path, "w") as handle:
        for index, fault_map in enumerate(maps):
            addresses = failing_addresses(fault_map)
            handle.write(f"M {index} {fault_map.kind} {len(addresses)}\n")
            for address, bits0, bits1 in addresses:
                handle.write(f"A {address:x} {bits0:x} {bits1:x}\n")
        handle.write("E\n")
