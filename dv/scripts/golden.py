#!/usr/bin/env python3
"""Golden TREE attention and output scoring."""

import argparse
import pathlib
import struct
import sys

import ml_dtypes
import numpy as np

BF16 = ml_dtypes.bfloat16
HEAD_DIM = 128
ROW_BYTES = 2 * HEAD_DIM
HEADER = struct.Struct("<8sIIIIIId")
HEADER_BYTES = 64
PARENT_BYTES = 64
MAGIC = b"YRTREE01"
TARGET_SHARE = 0.999
ULP_LIMIT = 2.0
FP32_MAX = float(np.finfo(np.float32).max)
BF16_OVERFLOW = float(2.0 ** 128 - 2.0 ** 119)


def bf16_ulp(exact):
    """BF16 ulp at the binade of each exact value, subnormal spacing below 2^-126."""
    magnitude = np.abs(exact)
    _, exponent = np.frexp(magnitude)
    exponent = np.where(magnitude < 2.0 ** -126, -126, exponent - 1)
    return np.ldexp(1.0, exponent - 7)


def ancestor_mask(parents):
    nodes = len(parents)
    mask = np.zeros((nodes, nodes), dtype=bool)
    for node in range(nodes):
        mask[node, node] = True
        if node > 0:
            mask[node] |= mask[parents[node]]
    return mask


def check_tree(parents):
    if parents[0] != -1:
        raise ValueError("node 0 is not the root")
    for node in range(1, len(parents)):
        if not 0 <= parents[node] < node:
            raise ValueError(f"parent of node {node} is {parents[node]}")


def saturate(values):
    """Clamp to the largest finite FP32 magnitude, as the score adder trees and scaling do."""
    return np.clip(values, -FP32_MAX, FP32_MAX)


def attention(query, key_prefix, value_prefix, key_nodes, value_nodes, parents, grp, scale):
    """Exact masked attention in float64 for every query row r = n grp + h.

    Scores saturate at the largest finite FP32 value before and after scaling. For products
    of one sign that equals the engine's saturating adder tree.
    """
    nodes = len(parents)
    visible_nodes = np.repeat(ancestor_mask(parents), grp, axis=0)

    # Score prefix and tree parts
    query = query.astype(np.float64)
    with np.errstate(invalid="ignore", over="ignore"):
        prefix_scores = saturate(saturate(query @ key_prefix.astype(np.float64).T) * scale)
        node_scores = saturate(saturate(query @ key_nodes.astype(np.float64).T) * scale)
    node_scores = np.where(visible_nodes, node_scores, -np.inf)

    # Normalise over both parts
    scores = np.concatenate([prefix_scores, node_scores], axis=1)
    peak = np.max(scores, axis=1, keepdims=True)
    with np.errstate(invalid="ignore", over="ignore"):
        weights = np.exp(scores - peak)
        weights /= np.sum(weights, axis=1, keepdims=True)
        values = np.concatenate([value_prefix, value_nodes], axis=0).astype(np.float64)
        exact = weights @ values

    # Round what lies beyond the largest BF16 value to infinity
    exact = np.where(exact >= BF16_OVERFLOW, np.inf, exact)
    return np.where(exact <= -BF16_OVERFLOW, -np.inf, exact)


def unspecified_rows(query, key_prefix, value_prefix, key_nodes, value_nodes, parents, grp):
    """Rows that see an infinite or NaN input, whose outputs the specification leaves open."""
    visible_nodes = np.repeat(ancestor_mask(parents), grp, axis=0)
    prefix_bad = bool(np.any(~np.isfinite(key_prefix.astype(np.float64))) or
                      np.any(~np.isfinite(value_prefix.astype(np.float64))))
    node_bad = (~np.isfinite(key_nodes.astype(np.float64)).all(axis=1) |
                ~np.isfinite(value_nodes.astype(np.float64)).all(axis=1))
    query_bad = ~np.isfinite(query.astype(np.float64)).all(axis=1)
    return query_bad | prefix_bad | np.any(visible_nodes & node_bad[np.newaxis, :], axis=1)


def score(got, exact):
    """Return a boolean array of elements within the ulp limit, and the error in ulps."""
    got = got.astype(np.float64)
    with np.errstate(invalid="ignore", over="ignore"):
        error = np.abs(got - exact) / bf16_ulp(exact)
    within = error <= ULP_LIMIT
    nan_exact = np.isnan(exact)
    within = np.where(nan_exact, np.isnan(got), within)
    inf_exact = np.isinf(exact)
    within = np.where(inf_exact, got == exact, within)
    error = np.where(within & (nan_exact | inf_exact), 0.0, error)
    error = np.where(np.isnan(error), np.inf, error)
    return within, error


def read_rows(blob, offset, rows):
    size = rows * ROW_BYTES
    if offset + size > len(blob):
        raise ValueError("dump is truncated")
    data = np.frombuffer(blob, dtype=BF16, count=rows * HEAD_DIM, offset=offset)
    return data.reshape(rows, HEAD_DIM), offset + size


def load_dump(path):
    blob = path.read_bytes()
    magic, prefix, nodes, grp, tenant, seq, _, scale = HEADER.unpack_from(blob, 0)
    if magic != MAGIC:
        raise ValueError("bad magic")
    if not (1 <= nodes <= 64 and 1 <= grp and nodes * grp <= 64):
        raise ValueError(f"bad shape nodes={nodes} grp={grp}")
    parents = np.frombuffer(blob, dtype=np.int8, count=nodes, offset=HEADER_BYTES).astype(int)
    offset = HEADER_BYTES + PARENT_BYTES
    rows = nodes * grp
    query, offset = read_rows(blob, offset, rows)
    key_prefix, offset = read_rows(blob, offset, prefix)
    value_prefix, offset = read_rows(blob, offset, prefix)
    key_nodes, offset = read_rows(blob, offset, nodes)
    value_nodes, offset = read_rows(blob, offset, nodes)
    output, offset = read_rows(blob, offset, rows)
    if offset != len(blob):
        raise ValueError("dump has trailing bytes")
    return dict(prefix=prefix, nodes=nodes, grp=grp, tenant=tenant, seq=seq, scale=scale,
                parents=parents, query=query, key_prefix=key_prefix, value_prefix=value_prefix,
                key_nodes=key_nodes, value_nodes=value_nodes, output=output)


def score_directory(folder, expected_count):
    dumps = sorted(folder.glob("tree_*.bin"))
    print(f"golden: {len(dumps)} TREE dumps in {folder}")
    if expected_count is not None and len(dumps) != expected_count:
        print(f"golden: FAIL expected {expected_count} dumps, found {len(dumps)}")
        return False

    total = 0
    passed = 0
    worst = 0.0
    open_total = 0
    for path in dumps:
        dump = load_dump(path)
        check_tree(dump["parents"])
        exact = attention(dump["query"], dump["key_prefix"], dump["value_prefix"],
                          dump["key_nodes"], dump["value_nodes"], dump["parents"],
                          dump["grp"], dump["scale"])

        # Keep the exact values and their rounding beside the dump
        path.with_suffix(".exact.f64").write_bytes(exact.astype("<f8").tobytes())
        path.with_suffix(".exact.bf16").write_bytes(exact.astype(BF16).tobytes())

        open_rows = unspecified_rows(dump["query"], dump["key_prefix"], dump["value_prefix"],
                                     dump["key_nodes"], dump["value_nodes"], dump["parents"],
                                     dump["grp"])
        within, error = score(dump["output"], exact)
        within, error = within[~open_rows], error[~open_rows]
        count = int(np.count_nonzero(within))
        total += within.size
        passed += count
        worst_here = float(np.max(error)) if error.size else 0.0
        worst = max(worst, worst_here)
        open_total += int(np.count_nonzero(open_rows))
        skipped = f", {int(np.count_nonzero(open_rows))} rows unspecified" if open_rows.any() else ""
        print(f"golden: {path.stem} ten={dump['tenant']} seq={dump['seq']} L={dump['prefix']} "
              f"nodes={dump['nodes']} grp={dump['grp']}: {count}/{within.size} within "
              f"{ULP_LIMIT:g} ulp, worst {worst_here:.2f} ulp{skipped}")

    if total == 0 and dumps and open_total > 0:
        print(f"golden: PASS no element to score, all {open_total} rows see infinities or NaNs")
        return True
    if total == 0:
        print("golden: no output elements scored")
        return expected_count == 0
    share = passed / total
    verdict = "PASS" if share >= TARGET_SHARE else "FAIL"
    print(f"golden: {verdict} {passed}/{total} elements within {ULP_LIMIT:g} ulp "
          f"({100.0 * share:.4f}%, target {100.0 * TARGET_SHARE:.1f}%), worst {worst:.2f} ulp")
    return share >= TARGET_SHARE


def random_bf16(generator, rows):
    return generator.standard_normal((rows, HEAD_DIM)).astype(np.float32).astype(BF16)


def fp32_engine(query, key_prefix, value_prefix, key_nodes, value_nodes, parents, grp, scale):
    """FP32 sums of exact BF16 products, as the engine is specified to compute."""
    visible_nodes = np.repeat(ancestor_mask(parents), grp, axis=0)
    keys = np.concatenate([key_prefix, key_nodes]).astype(np.float32)
    values = np.concatenate([value_prefix, value_nodes]).astype(np.float32)
    visible = np.concatenate(
        [np.ones((visible_nodes.shape[0], len(key_prefix)), dtype=bool), visible_nodes], axis=1)
    scores = (query.astype(np.float32) @ keys.T) * np.float32(scale)
    scores = np.where(visible, scores, np.float32(-np.inf))
    weights = np.exp(scores - np.max(scores, axis=1, keepdims=True)).astype(np.float32)
    output = (weights @ values) / np.sum(weights, axis=1, keepdims=True, dtype=np.float32)
    return output.astype(np.float32).astype(BF16)


def self_test(seed):
    """Check the ulp rule on known values and the scorer on an FP32 computation."""
    ok = True

    # Check the ulp rule
    cases = [(1.0, 2.0 ** -7), (1.5, 2.0 ** -7), (2.0, 2.0 ** -6), (-0.75, 2.0 ** -8),
             (0.0, 2.0 ** -133), (2.0 ** -130, 2.0 ** -133), (3.0e38, 2.0 ** 120)]
    for value, expected in cases:
        got = float(bf16_ulp(np.array([value]))[0])
        if got != expected:
            print(f"golden: FAIL ulp({value}) = {got}, expected {expected}")
            ok = False
    within, _ = score(np.array([1.0 + 2 * 2.0 ** -7, 1.0 + 3 * 2.0 ** -7, np.nan, np.inf]),
                      np.array([1.0, 1.0, np.nan, np.inf]))
    if within.tolist() != [True, False, True, True]:
        print(f"golden: FAIL scorer edges gave {within.tolist()}")
        ok = False

    # Check that saturated scores give the mean of the saturated tokens' values
    big = np.full((1, HEAD_DIM), 2.0 ** 62, dtype=np.float32).astype(BF16)
    keys = np.concatenate([big, big, random_bf16(np.random.default_rng(seed), 2)])
    values = np.arange(4 * HEAD_DIM, dtype=np.float32).reshape(4, HEAD_DIM).astype(BF16)
    exact = attention(big, keys, values, keys[:1], values[:1], np.array([-1]), 1, 0.125)
    mean = (values[0].astype(np.float64) * 2 + values[1].astype(np.float64)) / 3
    if not np.allclose(exact[0], mean):
        print("golden: FAIL saturated scores do not give the mean of the saturated values")
        ok = False
    if not np.all(np.isfinite(exact)):
        print("golden: FAIL saturated scores gave a non-finite output")
        ok = False

    # Score an FP32 computation over random trees
    generator = np.random.default_rng(seed)
    shapes = [(0, 1, 1), (17, 23, 2), (1000, 64, 1), (300, 16, 4), (8192, 64, 1)]
    for prefix, nodes, grp in shapes:
        parents = np.array([-1] + [int(generator.integers(0, node)) for node in range(1, nodes)])
        query = random_bf16(generator, nodes * grp)
        key_prefix, value_prefix = random_bf16(generator, prefix), random_bf16(generator, prefix)
        key_nodes, value_nodes = random_bf16(generator, nodes), random_bf16(generator, nodes)
        scale = float(np.float32(1.0 / np.sqrt(HEAD_DIM)))
        exact = attention(query, key_prefix, value_prefix, key_nodes, value_nodes, parents, grp,
                          scale)
        approx = fp32_engine(query, key_prefix, value_prefix, key_nodes, value_nodes, parents,
                             grp, scale)
        within, error = score(approx, exact)
        share = np.count_nonzero(within) / within.size
        verdict = "PASS" if share >= TARGET_SHARE else "FAIL"
        print(f"golden: {verdict} self-test L={prefix} nodes={nodes} grp={grp}: "
              f"{100.0 * share:.3f}% within, worst {float(np.max(error)):.2f} ulp")
        ok = ok and share >= TARGET_SHARE
    return ok


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    scorer = commands.add_parser("score", help="score the TREE dumps of one test run")
    scorer.add_argument("folder", type=pathlib.Path)
    scorer.add_argument("--expect", type=int, help="number of dumps the run must have left")
    checker = commands.add_parser("selftest", help="check the ulp rule and the scorer")
    checker.add_argument("--seed", type=int, default=1)
    arguments = parser.parse_args()

    if arguments.command == "score":
        try:
            ok = score_directory(arguments.folder, arguments.expect)
        except (OSError, ValueError) as error:
            print(f"golden: FAIL {error}")
            ok = False
    else:
        ok = self_test(arguments.seed)
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
