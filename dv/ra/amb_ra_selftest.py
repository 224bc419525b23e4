#!/usr/bin/env python3
from __future__ import annotations

import sys

import numpy as np

from amb_ra import (FaultMap, Shape, Signature, allocate, allocate_brute, allocation_signature,
                    check, first_fail_words, heuristic)
from amb_ra_gen import lanes, make_maps

failures = []


def expect(condition: bool, message: str) -> None:
    if not condition:
        failures.append(message)


# STEERING BY WORD
# Walks every logical word the way the steering does (CAM, spare row, IO shift) and looks up the
# cell behind every data bit. Independent of check(), which works from the faulty cells.
def reaches_fault(fault_map: FaultMap, signature: Signature) -> bool:
    shape = fault_map.shape
    faulty = {tuple(cell) for cell in fault_map.cells.tolist()}
    taken = set(signature.cols)
    data = [io for io in range(shape.io_width) if io not in taken][: shape.width]
    spare_of = {row: k for k, row in signature.rows.items()}
    for word in range(shape.depth):
        if word in signature.words:
            continue
        row = shape.scramble_row(word // shape.mux)
        if row in spare_of:
            row = shape.rows + spare_of[row]
        for io in data:
            if (row, word % shape.mux, io) in faulty:
                return True
    return False


def random_signature(shape: Shape, rng: np.random.Generator) -> Signature:
    signature = Signature()
    for k in range(shape.spare_rows):
        if rng.random() < 0.6:
            signature.rows[k] = int(rng.integers(shape.rows))
    if len(set(signature.rows.values())) != len(signature.rows):
        signature.rows = {}
    count = int(rng.integers(shape.spare_cols + 1))
    signature.cols = sorted(rng.choice(shape.io_width, size=count, replace=False).tolist())
    return signature


def small_maps(rng: np.random.Generator, count: int):
    for index in range(count):
        spare_rows = int(rng.integers(3))
        spare_cols = int(rng.integers(3))
        mux = int(rng.choice([1, 2]))
        shape = Shape(name="small", depth=8 * mux, width=6, mux=mux, spare_rows=spare_rows,
                      spare_cols=spare_cols, scramble_bits=2 if index % 3 == 0 else 0,
                      perm=(1, 0), invert=0b10)
        cells = np.stack([rng.integers(shape.raw_rows, size=8), rng.integers(mux, size=8),
                          rng.integers(shape.io_width, size=8)], axis=1)
        yield FaultMap(shape, "small", cells[: int(rng.integers(1, 9))])


def main() -> int:
    rng = np.random.Generator(np.random.PCG64(0x5E1F))

    # Scramble of collar 6: logical row 1 lands on physical row 6 (swap bits 0 and 1, invert 2)
    collar6 = Shape(name="c6", depth=1024, width=72, mux=4, spare_rows=2, spare_cols=2,
                    scramble_bits=4, perm=(1, 0, 2, 3), invert=0b0100)
    expect(collar6.scramble_row(1) == 6, "collar 6 scramble of row 1")
    expect(all(collar6.unscramble_row(collar6.scramble_row(r)) == r for r in range(256)),
           "collar 6 scramble round trip")

    # Design review maps P and Q on one spare row and one spare IO
    shape = Shape(name="dr12", depth=64, width=8, mux=1, spare_rows=1, spare_cols=1)
    map_p = FaultMap(shape, "P", [[10, 0, 3], [20, 0, 5]])
    map_q = FaultMap(shape, "Q", [[10, 0, 5], [20, 0, 3]])
    claim = Signature(rows={0: 10}, cols=[5])
    expect(not check(map_p, claim), "map P: row 10 and IO 5 rejected")
    expect(bool(check(map_q, claim)), "map Q: row 10 and IO 5 accepted")
    expect(allocate(map_p).repairable and allocate(map_q).repairable, "maps P and Q repairable")

    # The specified heuristics: ESP takes rows 102 and 103 first and runs out of spares, RM too
    shape22 = Shape(name="r2c2", depth=1024, width=72, mux=4, spare_rows=2, spare_cols=2)
    rows_first = FaultMap(shape22, "rows first", [[102, 0, 54], [102, 3, 53], [103, 0, 54],
                                                  [103, 3, 53], [117, 3, 33], [117, 3, 34],
                                                  [255, 3, 8]])
    expect(allocate(rows_first).repairable, "rows-first map repairable")
    expect(not heuristic(rows_first, "ESP") and not heuristic(rows_first, "RM"),
           "rows-first map repaired by the specified heuristics")
    expect(heuristic(map_p, "ESP") and heuristic(map_q, "RM"), "maps P and Q by the heuristics")

    # A fault in the spare row itself: row 10 needs the spare row, whose IO 2 is bad
    map_spare = FaultMap(shape, "spare", [[10, 0, 1], [10, 0, 4], [64, 0, 2]])
    expect(allocate(map_spare).repairable, "spare row fault covered by the spare IO")
    expect(bool(check(map_spare, Signature(rows={0: 10}))), "faulty spare row accepted")
    expect(not check(map_spare, Signature(rows={0: 10}, cols=[2])), "spare row with IO 2 out")

    # A main-row fault in the spare IO is an ordinary cell fault
    map_spare_io = FaultMap(shape, "spare io", [[3, 0, 8], [9, 0, 1]])
    expect(allocate(map_spare_io).repairable, "main fault in the spare IO")
    expect(bool(check(map_spare_io, Signature(cols=[1]))), "spare IO fault reached")
    expect(not check(map_spare_io, Signature(rows={0: 3}, cols=[1])), "spare IO row replaced")

    # Encoding faults
    expect(bool(check(map_p, Signature(rows={0: 10}, cols=[5, 5]))), "repeated column")
    expect(bool(check(map_p, Signature(rows={1: 10}, cols=[5]))), "row entry past R")
    expect(bool(Signature.decode(0, [0] * 4, 0b10, [0, 5, 0, 0], 0, [0] * 8).errors),
           "column entry after an invalid one")

    # Exhaustive search against trying every signature, and check() against the word walk
    for index, fault_map in enumerate(small_maps(rng, 1500)):
        allocation = allocate(fault_map)
        expect(allocation.repairable == allocate_brute(fault_map),
               f"small map {index}: search and brute force differ on {fault_map.cells.tolist()}")
        if allocation.repairable:
            signature = allocation_signature(allocation)
            expect(not check(fault_map, signature), f"small map {index}: own repair rejected")
            expect(not reaches_fault(fault_map, signature), f"small map {index}: repair leaks")
        for _ in range(4):
            signature = random_signature(fault_map.shape, rng)
            expect(bool(check(fault_map, signature)) == reaches_fault(fault_map, signature),
                   f"small map {index}: check and word walk differ on {signature.text()}")

    # Generated maps of every lane: own repairs pass, WORD by distinct words
    for name, shape, seed in lanes():
        for fault_map in make_maps(shape, seed, 60):
            allocation = allocate(fault_map)
            if shape.scheme == "WORD":
                words = first_fail_words(fault_map)
                expect(sorted(words) == fault_map.failing_words().tolist(), f"{name}: word order")
                expect(allocation.repairable == (len(words) <= 8), f"{name}: WORD count")
                if allocation.repairable:
                    expect(not check(fault_map, Signature(words=words)), f"{name}: word repair")
                    if words:
                        expect(bool(check(fault_map, Signature(words=words[1:]))),
                               f"{name}: missing word accepted")
            elif allocation.repairable:
                signature = allocation_signature(allocation)
                expect(not check(fault_map, signature), f"{name}: own repair rejected")

    for message in failures[:20]:
        print("FAIL", message)
    print(f"{'FAIL' if failures else 'PASS'} ra selftest ({len(failures)} failures)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
