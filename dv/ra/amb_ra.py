from __future__ import annotations

import itertools
from dataclasses import dataclass, field
from functools import lru_cache

import numpy as np

# Package limits (amb_repair_t)
MAX_SPARE_ROWS = 4
MAX_SPARE_COLS = 4
MAX_SPARE_WORDS = 8


# SHAPES
@dataclass(frozen=True)
class Shape:
    """One collar shape, as far as the redundancy analysis sees it."""

    name: str
    depth: int
    width: int
    mux: int
    spare_rows: int = 0
    spare_cols: int = 0
    spare_words: int = 0
    scheme: str = "ESP"
    scramble_bits: int = 0
    perm: tuple = ()
    invert: int = 0

    @property
    def rows(self) -> int:
        return self.depth // self.mux

    @property
    def io_width(self) -> int:
        return self.width + self.spare_cols

    @property
    def raw_words(self) -> int:
        return self.depth + self.spare_rows * self.mux

    @property
    def raw_rows(self) -> int:
        return self.rows + self.spare_rows

    def scramble_row(self, logical: int) -> int:
        """Physical row of a logical main row (bit i is logical bit perm[i], inverted by invert[i])."""
        physical = logical
        for i in range(self.scramble_bits):
            value = ((logical >> self.perm[i]) & 1) ^ ((self.invert >> i) & 1)
            physical = (physical & ~(1 << i)) | (value << i)
        return physical

    def unscramble_row(self, physical: int) -> int:
        logical = physical
        for i in range(self.scramble_bits):
            value = ((physical >> i) & 1) ^ ((self.invert >> i) & 1)
            logical = (logical & ~(1 << self.perm[i])) | (value << self.perm[i])
        return logical

    def row_tables(self):
        """Physical-to-logical and logical-to-physical main row tables."""
        return _row_tables(self)

    def raw_addresses(self, cells: np.ndarray) -> np.ndarray:
        """Logical raw addresses of physical cells."""
        logical, _ = self.row_tables()
        rows = cells[:, 0]
        spare = rows >= self.rows
        main_rows = np.where(spare, 0, rows)
        return np.where(spare, self.depth + (rows - self.rows) * self.mux,
                        logical[main_rows] * self.mux) + cells[:, 1]

    def _build_row_tables(self):
        physical = np.arange(self.rows, dtype=np.int64)
        logical = np.array([self.unscramble_row(int(r)) for r in physical], dtype=np.int64)
        forward = np.empty(self.rows, dtype=np.int64)
        forward[logical] = physical
        return logical, forward

    def raw_address(self, row: int, select: int) -> int:
        """Logical raw address of physical row and mux select (spare rows after the main rows)."""
        if row >= self.rows:
            return self.depth + (row - self.rows) * self.mux + select
        return self.unscramble_row(row) * self.mux + select

    def describe(self) -> str:
        spare = (f"{self.spare_words} words" if self.scheme == "WORD" else
                 f"R={self.spare_rows} C={self.spare_cols}")
        scramble = f" scramble {self.scramble_bits}" if self.scramble_bits else ""
        return f"{self.depth}x{self.width} mux {self.mux} {spare} {self.scheme}{scramble}"


@lru_cache(maxsize=None)
def _row_tables(shape: Shape):
    return shape._build_row_tables()


# FAULT MAPS
@dataclass
class FaultMap:
    """Faulty physical cells of one collar: row (spare row k is rows + k), mux select, IO."""

    shape: Shape
    kind: str
    cells: np.ndarray  # int64 (n, 3): row, select, io
    polarity: np.ndarray = field(default=None)  # int8 (n,): 1 fails reading 0, 2 reading 1, 3 both

    def __post_init__(self):
        self.cells = np.unique(np.asarray(self.cells, dtype=np.int64).reshape(-1, 3), axis=0)
        if self.polarity is None or len(self.polarity) != len(self.cells):
            self.polarity = np.full(len(self.cells), 3, dtype=np.int8)

    def main_cells(self) -> np.ndarray:
        return self.cells[self.cells[:, 0] < self.shape.rows]

    def spare_cells(self) -> np.ndarray:
        return self.cells[self.cells[:, 0] >= self.shape.rows]

    def row_masks(self) -> dict:
        """IO mask of every faulty main row."""
        masks: dict = {}
        for row, _, io in self.main_cells():
            masks[int(row)] = masks.get(int(row), 0) | (1 << int(io))
        return masks

    def spare_masks(self) -> list:
        masks = [0] * self.shape.spare_rows
        for row, _, io in self.spare_cells():
            masks[int(row) - self.shape.rows] |= 1 << int(io)
        return masks

    def failing_words(self) -> np.ndarray:
        """Distinct logical words (depth space) with a faulty main cell."""
        main = self.main_cells()
        if len(main) == 0:
            return np.zeros(0, dtype=np.int64)
        logical, _ = self.shape.row_tables()
        return np.unique(logical[main[:, 0]] * self.shape.mux + main[:, 1])


def popcount(value: int) -> int:
    return value.bit_count()


# EXHAUSTIVE ALLOCATION
# Spare IOs and main IOs are alike once the shift is free: a repair exists when some main rows
# (at most the number of spare rows put in use) can be replaced so that the faulty IOs of the
# remaining main rows and of the spare rows in use number at most C. Those IOs are taken out of
# the data path. The search enumerates every set of spare rows, and for each one branches on
# every uncovered row (replace it, or take all its IOs out), with must-repair rows and IOs forced
# first. Each branch uses a spare, so the search is complete within depth R + C.
def _search(rows: list, spare_rows_left: int, taken: int, limit: int):
    uncovered = [(row, mask) for row, mask in rows if mask & ~taken]
    if not uncovered:
        return [], taken

    # Must-repair rows
    forced = [(row, mask) for row, mask in uncovered if popcount(mask | taken) > limit]
    if forced:
        if len(forced) > spare_rows_left:
            return None
        forced_rows = {row for row, _ in forced}
        rest = [(row, mask) for row, mask in uncovered if row not in forced_rows]
        found = _search(rest, spare_rows_left - len(forced), taken, limit)
        if found is None:
            return None
        return sorted(forced_rows) + found[0], found[1]

    if spare_rows_left == 0:
        union = taken
        for _, mask in uncovered:
            union |= mask
        return ([], union) if popcount(union) <= limit else None

    # Must-repair IOs
    counts: dict = {}
    for _, mask in uncovered:
        rest = mask & ~taken
        while rest:
            low = rest & -rest
            counts[low] = counts.get(low, 0) + 1
            rest ^= low
    forced_ios = 0
    for io_bit, count in counts.items():
        if count > spare_rows_left:
            forced_ios |= io_bit
    if forced_ios:
        if popcount(taken | forced_ios) > limit:
            return None
        return _search(uncovered, spare_rows_left, taken | forced_ios, limit)

    # Now a row replacement covers at most limit - |taken| new IOs of a row, and an IO taken out at
    # most spare_rows_left rows, so more uncovered cells than twice their product cannot be covered.
    room = limit - popcount(taken)
    cells = sum(popcount(mask & ~taken) for _, mask in uncovered)
    if cells > 2 * room * spare_rows_left:
        return None

    # Branch on the first uncovered row
    row, mask = uncovered[0]
    rest = uncovered[1:]
    found = _search(rest, spare_rows_left - 1, taken, limit)
    if found is not None:
        return [row] + found[0], found[1]
    if popcount(taken | mask) <= limit:
        return _search(rest, spare_rows_left, taken | mask, limit)
    return None


def _dominated(used: tuple, spare_masks: list) -> bool:
    """A spare row left unused is at least as clean as one in use (ties go to the lower index)."""
    for spare in used:
        for other in range(len(spare_masks)):
            if other in used:
                continue
            inside = spare_masks[other] & ~spare_masks[spare] == 0
            if inside and (spare_masks[other] != spare_masks[spare] or other < spare):
                return True
    return False


@dataclass
class Allocation:
    repairable: bool
    replaced: dict = field(default_factory=dict)  # spare row index -> main row
    taken: list = field(default_factory=list)  # IOs taken out of the data path, ascending


def allocate(fault_map: FaultMap) -> Allocation:
    """Exact repairability of a row and column map, with one repair when there is one."""
    shape = fault_map.shape
    if shape.scheme == "WORD":
        words = fault_map.failing_words()
        return Allocation(len(words) <= shape.spare_words)
    rows = sorted(fault_map.row_masks().items())
    spare_masks = fault_map.spare_masks()
    limit = shape.spare_cols
    for count in range(shape.spare_rows + 1):
        for used in itertools.combinations(range(shape.spare_rows), count):
            if _dominated(used, spare_masks):
                continue
            taken = 0
            for k in used:
                taken |= spare_masks[k]
            if popcount(taken) > limit:
                continue
            found = _search(rows, count, taken, limit)
            if found is None:
                continue
            replaced_rows, taken = found
            replaced = dict(zip(used, replaced_rows))
            # The faulty IOs of the spare rows in use are listed too, so the repair also meets
            # the specification's rule that those faults lie in listed IOs.
            ios = [io for io in range(shape.io_width) if (taken >> io) & 1]
            return Allocation(True, replaced, ios)
    return Allocation(False)


def allocate_brute(fault_map: FaultMap) -> bool:
    """Repairability by trying every signature on small maps, checked cell by cell."""
    shape = fault_map.shape
    faulty_rows = sorted(fault_map.row_masks())
    for row_count in range(min(shape.spare_rows, len(faulty_rows)) + 1):
        for replaced_rows in itertools.combinations(faulty_rows, row_count):
            for spares in itertools.permutations(range(shape.spare_rows), row_count):
                for col_count in range(shape.spare_cols + 1):
                    for ios in itertools.combinations(range(shape.io_width), col_count):
                        signature = Signature()
                        for k, row in zip(spares, replaced_rows):
                            signature.rows[k] = row
                        signature.cols = list(ios)
                        if not check(fault_map, signature):
                            return True
    return False


# REPAIR SIGNATURES
@dataclass
class Signature:
    """An amb_repair_t: row entries by spare index, column entries in order, word entries."""

    rows: dict = field(default_factory=dict)  # entry k -> main physical row
    cols: list = field(default_factory=list)  # valid column entries, entry 0 first
    words: list = field(default_factory=list)  # valid word entries, entry 0 first
    errors: list = field(default_factory=list)  # encoding faults found when decoding

    @staticmethod
    def decode(row_valid, row_values, col_valid, col_values, word_valid, word_values):
        """From the valid masks and value lists of the packed struct."""
        signature = Signature()
        for k in range(MAX_SPARE_ROWS):
            if (row_valid >> k) & 1:
                signature.rows[k] = row_values[k]
        seen_invalid = False
        for k in range(MAX_SPARE_COLS):
            if (col_valid >> k) & 1:
                if seen_invalid:
                    signature.errors.append(f"column entry {k} valid after an invalid entry")
                signature.cols.append(col_values[k])
            else:
                seen_invalid = True
        seen_invalid = False
        for k in range(MAX_SPARE_WORDS):
            if (word_valid >> k) & 1:
                if seen_invalid:
                    signature.errors.append(f"word entry {k} valid after an invalid entry")
                signature.words.append(word_values[k])
            else:
                seen_invalid = True
        return signature

    def spares_used(self) -> int:
        return len(self.rows) + len(self.cols) + len(self.words)

    def text(self) -> str:
        rows = " ".join(f"r{k}={v}" for k, v in sorted(self.rows.items()))
        cols = " ".join(f"c={v}" for v in self.cols)
        words = " ".join(f"w={v}" for v in self.words)
        return " ".join(x for x in (rows, cols, words) if x) or "empty"


def data_ios(shape: Shape, taken: list) -> np.ndarray:
    """IOs that carry data bits 0 to W-1: the first W IOs not taken out."""
    free = [io for io in range(shape.io_width) if io not in set(taken)]
    return np.array(free[: shape.width], dtype=np.int64)


def check(fault_map: FaultMap, signature: Signature) -> list:
    """Every way the signature lets a repaired access reach a faulty cell or breaks the encoding."""
    shape = fault_map.shape
    problems = list(signature.errors)

    # Encoding
    for k, row in signature.rows.items():
        if k >= shape.spare_rows:
            problems.append(f"row entry {k} valid with only {shape.spare_rows} spare rows")
        if not 0 <= row < shape.rows:
            problems.append(f"row entry {k} names row {row}, past {shape.rows} rows")
    if len(set(signature.rows.values())) != len(signature.rows):
        problems.append("two row entries name one row")
    if len(signature.cols) > shape.spare_cols:
        problems.append(f"{len(signature.cols)} column entries with {shape.spare_cols} spare IOs")
    if any(b <= a for a, b in zip(signature.cols, signature.cols[1:])):
        problems.append(f"column entries not ascending: {signature.cols}")
    if any(not 0 <= io < shape.io_width for io in signature.cols):
        problems.append(f"column entry past {shape.io_width} IOs: {signature.cols}")
    if len(signature.words) > shape.spare_words:
        problems.append(f"{len(signature.words)} word entries with {shape.spare_words} spare words")
    if len(set(signature.words)) != len(signature.words):
        problems.append("two word entries name one word")
    if any(not 0 <= word < shape.depth for word in signature.words):
        problems.append(f"word entry past depth {shape.depth}: {signature.words}")
    if problems:
        return problems

    # Cell by cell
    used = np.zeros(shape.io_width, dtype=bool)
    used[data_ios(shape, signature.cols)] = True
    logical, _ = shape.row_tables()
    cam = np.array(sorted(signature.words), dtype=np.int64)
    replaced = np.zeros(shape.rows, dtype=bool)
    for row in signature.rows.values():
        replaced[row] = True

    main = fault_map.main_cells()
    if len(main):
        words = logical[main[:, 0]] * shape.mux + main[:, 1]
        reach = ~np.isin(words, cam) & ~replaced[main[:, 0]] & used[main[:, 2]]
        for row, select, io in main[reach][:4]:
            problems.append(f"main row {row} select {select} IO {io} still reached")

    spare = fault_map.spare_cells()
    for k, row in signature.rows.items():
        cells = spare[spare[:, 0] == shape.rows + k]
        if len(cells) == 0:
            continue
        words = logical[row] * shape.mux + cells[:, 1]
        reach = ~np.isin(words, cam) & used[cells[:, 2]]
        for _, select, io in cells[reach][:4]:
            problems.append(f"spare row {k} (for row {row}) select {select} IO {io} reached")
    return problems


def spec_deviations(fault_map: FaultMap, signature: Signature) -> list:
    """Faults of a spare row in use outside the listed IOs (stricter than the cell check)."""
    shape = fault_map.shape
    masks = fault_map.spare_masks()
    listed = sum(1 << io for io in signature.cols)
    return [k for k in signature.rows if k < shape.spare_rows and masks[k] & ~listed]


def allocation_signature(allocation: Allocation) -> Signature:
    signature = Signature()
    signature.rows = dict(allocation.replaced)
    signature.cols = list(allocation.taken)
    return signature


# SPECIFIED HEURISTICS
# ESP and RM as the specification words them, for comparison with the design: spare IOs are column
# lines like the main IOs, must-repair is applied again before every step, then the scheme's line
# choice, spare rows bound by health, and the final cell check. The table limit is not modelled.
def heuristic(fault_map: FaultMap, scheme: str) -> bool:
    shape = fault_map.shape
    spare_rows, spare_cols = shape.spare_rows, shape.spare_cols
    cells = {(int(r), int(io)) for r, _, io in fault_map.main_cells()}
    spare_masks = fault_map.spare_masks()
    rows_out: list = []
    ios_out: list = []

    def uncovered():
        return {(r, io) for r, io in cells if r not in rows_out and io not in ios_out}

    def line_counts():
        rows: dict = {}
        ios: dict = {}
        for r, io in uncovered():
            rows[r] = rows.get(r, 0) + 1
            ios[io] = ios.get(io, 0) + 1
        return rows, ios

    while True:
        # Must-repair with what is left, the lowest row first, then the lowest IO
        changed = True
        while changed:
            changed = False
            rows, ios = line_counts()
            for row, count in sorted(rows.items()):
                if count > spare_cols - len(ios_out):
                    if len(rows_out) == spare_rows:
                        return False
                    rows_out.append(row)
                    changed = True
                    break
            if changed:
                continue
            for io, count in sorted(ios.items()):
                if count > spare_rows - len(rows_out):
                    if len(ios_out) == spare_cols:
                        return False
                    ios_out.append(io)
                    changed = True
                    break
        left = uncovered()
        if not left:
            break
        rows, ios = line_counts()
        row_left = len(rows_out) < spare_rows
        io_left = len(ios_out) < spare_cols
        if not row_left and not io_left:
            return False
        if scheme == "RM":
            best_row = max(rows.items(), key=lambda item: (item[1], -item[0]))
            best_io = max(ios.items(), key=lambda item: (item[1], -item[0]))
            if row_left and (not io_left or best_row[1] >= best_io[1]):
                rows_out.append(best_row[0])
            else:
                ios_out.append(best_io[0])
        else:
            multi_rows = [r for r, n in sorted(rows.items()) if n > 1]
            multi_ios = [i for i, n in sorted(ios.items()) if n > 1]
            if multi_rows and row_left:
                rows_out.append(multi_rows[0])
            elif multi_ios and io_left:
                ios_out.append(multi_ios[0])
            else:
                row, io = sorted(left)[0]
                if row_left and spare_rows - len(rows_out) >= spare_cols - len(ios_out):
                    rows_out.append(row)
                elif io_left:
                    ios_out.append(io)
                else:
                    rows_out.append(row)

    # Spare rows in order of the fewest faulty IOs not taken out, the lower index on a tie; a
    # spare row's faulty IOs are taken out too when the entries allow, else it is passed over
    listed = set(ios_out)
    listed_mask = sum(1 << io for io in listed)
    order = sorted(range(spare_rows), key=lambda k: (popcount(spare_masks[k] & ~listed_mask), k))
    chosen: list = []
    for k in order:
        if len(chosen) == len(rows_out):
            break
        extra = {io for io in range(shape.io_width) if (spare_masks[k] >> io) & 1} - listed
        if len(listed | extra) <= spare_cols:
            listed |= extra
            chosen.append(k)
    if len(chosen) < len(rows_out):
        return False
    replaced = dict(zip(sorted(chosen), sorted(rows_out)))
    return not check(fault_map, Signature(rows=replaced, cols=sorted(listed)))


# FAIL STREAM
# March C- reads: up r0, up r1, down r0, down r1, then r0. Addresses run row-fast over the raw
# space, k -> (k mod rows) x mux + k / rows, so the position of address a = row x mux + m is
# m x rows + row.
MARCH_READS = ((0, +1), (1, +1), (0, -1), (1, -1), (0, +1))


def failing_addresses(fault_map: FaultMap):
    """Failing raw addresses in up order, with the failing IOs when reading 0 and reading 1."""
    shape = fault_map.shape
    cells = fault_map.cells
    if len(cells) == 0:
        return []
    address = shape.raw_addresses(cells)
    rows_raw = shape.raw_rows
    position = (address % shape.mux) * rows_raw + address // shape.mux
    entries: dict = {}
    for a, p, io, pol in zip(address, position, cells[:, 2], fault_map.polarity):
        entry = entries.setdefault(int(a), [int(p), 0, 0])
        if pol & 1:
            entry[1] |= 1 << int(io)
        if pol & 2:
            entry[2] |= 1 << int(io)
    ordered = sorted(entries.items(), key=lambda item: item[1][0])
    return [(a, bits0, bits1) for a, (_, bits0, bits1) in ordered]


def first_fail_words(fault_map: FaultMap) -> list:
    """Logical words in the order of their first failing read in the March C- stream."""
    shape = fault_map.shape
    addresses = failing_addresses(fault_map)
    order: list = []
    seen: set = set()
    for polarity, direction in MARCH_READS:
        sequence = addresses if direction > 0 else addresses[::-1]
        for address, bits0, bits1 in sequence:
            bits = bits1 if polarity else bits0
            if bits and address < shape.depth and address not in seen:
                seen.add(address)
                order.append(address)
    return order
