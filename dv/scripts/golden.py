#!/usr/bin/env python3
"""Golden TREE attention and output scoring."""

import argparse
import hashlib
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
FAR_ULPS = 8.0
MODEL_ULPS = 1.0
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


def cancellation(dump, row, dim):
    """Sum of the magnitudes of a row's weighted values in one dimension over the magnitude of their sum."""
    visible_nodes = np.repeat(ancestor_mask(dump["parents"]), dump["grp"], axis=0)[row]
    visible = np.concatenate([np.ones(dump["prefix"], dtype=bool), visible_nodes])
    keys = np.concatenate([dump["key_prefix"], dump["key_nodes"]]).astype(np.float64)
    values = np.concatenate([dump["value_prefix"], dump["value_nodes"]]).astype(np.float64)
    scores = saturate(saturate(keys @ dump["query"][row].astype(np.float64)) * dump["scale"])
    scores = np.where(visible, scores, -np.inf)
    weights = np.exp(scores - np.max(scores))
    terms = weights / np.sum(weights) * values[:, dim]
    with np.errstate(divide="ignore"):
        return float(np.sum(np.abs(terms)) / abs(np.sum(terms)))


def far_elements(name, dump, exact, error, open_rows):
    """Print every scored element beyond FAR_ULPS beside the FP32 model's value.

    Return the number of such elements, how many have the model's bits, and how many lie more
    than MODEL_ULPS from it, which only a data fault explains.
    """
    far = (error > FAR_ULPS) & ~open_rows[:, np.newaxis]
    count = int(np.count_nonzero(far))
    if count == 0:
        return 0, 0, 0
    model = fp32_model(dump)
    _, model_error = score(model, exact)
    got = dump["output"].astype(np.float64)
    with np.errstate(invalid="ignore"):
        apart = np.abs(got - model.astype(np.float64)) / bf16_ulp(model.astype(np.float64))
    same = far & (model.view(np.uint16) == dump["output"].view(np.uint16))
    astray = far & ~same & ~(apart <= MODEL_ULPS)
    for row, dim in zip(*np.nonzero(far)):
        if same[row, dim]:
            verdict = "same bits as the FP32 model"
        elif astray[row, dim]:
            verdict = f"FAIL {apart[row, dim]:.2f} ulp from the FP32 model"
        else:
            verdict = f"{apart[row, dim]:.2f} ulp from the FP32 model"
        print(f"golden:   {name} row {row} dim {dim}: got {got[row, dim]:.6g}, "
              f"exact {exact[row, dim]:.6g}, {error[row, dim]:.2f} ulp, cancellation "
              f"{cancellation(dump, row, dim):.2g}; FP32 model {float(model[row, dim]):.6g}, "
              f"{model_error[row, dim]:.2f} ulp; {verdict}")
    return count, int(np.count_nonzero(same)), int(np.count_nonzero(astray))


def input_key(dump):
    """Digest of every input of one TREE, to find the same job in another run."""
    digest = hashlib.sha256()
    digest.update(struct.pack("<IIId", dump["prefix"], dump["nodes"], dump["grp"], dump["scale"]))
    digest.update(dump["parents"].astype(np.int8).tobytes())
    for name in ("query", "key_prefix", "value_prefix", "key_nodes", "value_nodes"):
        digest.update(dump[name].tobytes())
    return digest.hexdigest()


def load_folder(folder):
    return [(path.stem, load_dump(path)) for path in sorted(folder.glob("tree_*.bin"))]


def compare_twin(dumps, twin_dumps):
    """Compare each output bit for bit with the twin run's output of the same inputs."""
    twins = {}
    for name, dump in twin_dumps:
        twins.setdefault(input_key(dump), (name, dump["output"]))

    compared = 0
    differing = 0
    for name, dump in dumps:
        found = twins.get(input_key(dump))
        if found is None:
            continue
        compared += 1
        twin_name, twin_output = found
        diff = dump["output"].view(np.uint16) != twin_output.view(np.uint16)
        if np.any(diff):
            differing += 1
            row, dim = (int(index[0]) for index in np.nonzero(diff))
            print(f"golden: FAIL {name} differs from {twin_name} of the twin run in "
                  f"{int(np.count_nonzero(diff))} elements, first row {row} dim {dim}: "
                  f"{float(dump['output'][row, dim]):.6g} against {float(twin_output[row, dim]):.6g}")
        else:
            print(f"golden: {name} equals {twin_name} of the twin run bit for bit")
    if compared == 0:
        print("golden: FAIL no TREE of this run has the inputs of a TREE of the twin run")
        return False
    verdict = "FAIL" if differing else "PASS"
    print(f"golden: {verdict} {compared - differing}/{compared} TREEs equal their twin run's "
          f"outputs bit for bit")
    return differing == 0


def score_directory(folder, expected_count, twin_folder=None):
    dumps = sorted(folder.glob("tree_*.bin"))
    print(f"golden: {len(dumps)} TREE dumps in {folder}")
    if expected_count is not None and len(dumps) != expected_count:
        print(f"golden: FAIL expected {expected_count} dumps, found {len(dumps)}")
        return False

    total = 0
    passed = 0
    worst = 0.0
    open_total = 0
    far_total = 0
    far_model = 0
    far_astray = 0
    loaded = []
    for path in dumps:
        dump = load_dump(path)
        check_tree(dump["parents"])
        loaded.append((path.stem, dump))
        exact = attention(dump["query"], dump["key_prefix"], dump["value_prefix"],
                          dump["key_nodes"], dump["value_nodes"], dump["parents"],
                          dump["grp"], dump["scale"])

        # Keep the exact values and their rounding beside the dump
        path.with_suffix(".exact.f64").write_bytes(exact.astype("<f8").tobytes())
        path.with_suffix(".exact.bf16").write_bytes(exact.astype(BF16).tobytes())

        open_rows = unspecified_rows(dump["query"], dump["key_prefix"], dump["value_prefix"],
                                     dump["key_nodes"], dump["value_nodes"], dump["parents"],
                                     dump["grp"])
        within_all, error_all = score(dump["output"], exact)
        within, error = within_all[~open_rows], error_all[~open_rows]
        count = int(np.count_nonzero(within))
        total += within.size
        passed += count
        worst_here = float(np.max(error)) if error.size else 0.0
        worst = max(worst, worst_here)
        open_total += int(np.count_nonzero(open_rows))
        far_here = int(np.count_nonzero(error > FAR_ULPS))
        skipped = f", {int(np.count_nonzero(open_rows))} rows unspecified" if open_rows.any() else ""
        print(f"golden: {path.stem} ten={dump['tenant']} seq={dump['seq']} L={dump['prefix']} "
              f"nodes={dump['nodes']} grp={dump['grp']}: {count}/{within.size} within "
              f"{ULP_LIMIT:g} ulp, {far_here} beyond {FAR_ULPS:g} ulp, worst {worst_here:.2f} ulp"
              f"{skipped}")

        # Set each far element beside the FP32 model of the specified arithmetic
        far_count, same_count, astray_count = far_elements(path.stem, dump, exact, error_all,
                                                              open_rows)
        far_total += far_count
        far_model += same_count
        far_astray += astray_count

    twin_ok = True
    if twin_folder is not None:
        twin_dumps = load_folder(twin_folder)
        print(f"golden: {len(twin_dumps)} TREE dumps in the twin run {twin_folder}")
        twin_ok = compare_twin(loaded, twin_dumps)
    print(f"golden: {far_total} elements beyond {FAR_ULPS:g} ulp, {far_model} of them with the "
          f"FP32 model's bits, {far_astray} more than {MODEL_ULPS:g} ulp from it")
    model_ok = far_astray == 0
    if not model_ok:
        print(f"golden: FAIL {far_astray} elements beyond {FAR_ULPS:g} ulp lie more than "
              f"{MODEL_ULPS:g} ulp from the FP32 model of the arithmetic")
    checks_ok = twin_ok and model_ok

    if total == 0 and dumps and open_total > 0:
        print(f"golden: PASS no element to score, all {open_total} rows see infinities or NaNs")
        return checks_ok
    if total == 0:
        print("golden: no output elements scored")
        return expected_count == 0 and checks_ok
    share = passed / total
    verdict = "PASS" if share >= TARGET_SHARE and checks_ok else "FAIL"
    print(f"golden: {verdict} {passed}/{total} elements within {ULP_LIMIT:g} ulp "
          f"({100.0 * share:.4f}%, target {100.0 * TARGET_SHARE:.1f}%), worst {worst:.2f} ulp"
          f"{'' if twin_ok else ', outputs differ from the twin run'}"
          f"{'' if model_ok else ', far elements off the FP32 model'}")
    return share >= TARGET_SHARE and checks_ok


# Float32 model of the specified arithmetic

FP32 = np.float32
FP32_MIN_NORMAL = FP32(2.0 ** -126)
LOG2E = np.frombuffer(struct.pack("<I", 0x3FB8AA3B), dtype=np.float32)[0]
GROUP_TOKENS = 4
SCORE_CHUNK = 256


def flush(values):
    """Flush results below the smallest normal to a zero of their sign, as every primitive does."""
    values = np.asarray(values, dtype=FP32)
    return np.where(np.abs(values) < FP32_MIN_NORMAL, np.copysign(FP32(0.0), values), values)


def exp2_fp32(values):
    """2^x rounded to FP32, with the primitive's limits at -126 and 128."""
    values = np.asarray(values, dtype=FP32)
    with np.errstate(over="ignore", under="ignore", invalid="ignore"):
        result = np.exp2(values.astype(np.float64)).astype(FP32)
    result = np.where(values < -126, FP32(0.0), result)
    return np.where(np.abs(values) < FP32_MIN_NORMAL, FP32(1.0), result).astype(FP32)


def tree_scores(query, keys, factor):
    """Scaled scores of every row and token, each the sum of exact products in adder-tree order."""
    query = query.astype(FP32)
    scores = np.empty((query.shape[0], keys.shape[0]), dtype=FP32)
    with np.errstate(over="ignore", invalid="ignore", under="ignore"):
        for start in range(0, keys.shape[0], SCORE_CHUNK):
            chunk = keys[start:start + SCORE_CHUNK].astype(FP32)
            level = saturate(flush(query[:, np.newaxis, :] * chunk[np.newaxis, :, :])).astype(FP32)

            # Add neighbouring dimensions, then neighbouring pairs, up to the root
            while level.shape[-1] > 1:
                level = saturate(flush(level[..., 0::2] + level[..., 1::2])).astype(FP32)
            scores[:, start:start + chunk.shape[0]] = level[..., 0]
        return saturate(flush(scores * factor)).astype(FP32)


def fp32_model(dump):
    """Outputs of the online softmax in FP32, group by group, as the Stream datapath document gives."""
    parents, grp = dump["parents"], dump["grp"]
    rows = dump["nodes"] * grp
    prefix = dump["prefix"]
    visible_nodes = np.repeat(ancestor_mask(parents), grp, axis=0)
    keys = np.concatenate([dump["key_prefix"], dump["key_nodes"]])
    values = np.concatenate([dump["value_prefix"], dump["value_nodes"]]).astype(FP32)
    visible = np.concatenate([np.ones((rows, prefix), dtype=bool), visible_nodes], axis=1)

    # Form the scale factor once, then every score
    with np.errstate(over="ignore"):
        factor = saturate(FP32(dump["scale"]) * LOG2E).astype(FP32)
    scores = tree_scores(dump["query"], keys, factor)
    scores = np.where(visible, scores, FP32(-np.inf))

    # Cut prefix and nodes into groups of four from their own first token
    groups = [range(start, min(start + GROUP_TOKENS, prefix))
              for start in range(0, prefix, GROUP_TOKENS)]
    groups += [range(prefix + start, prefix + min(start + GROUP_TOKENS, dump["nodes"]))
               for start in range(0, dump["nodes"], GROUP_TOKENS)]

    peak = np.full(rows, -np.inf, dtype=FP32)
    total = np.zeros(rows, dtype=FP32)
    seen = np.zeros(rows, dtype=bool)
    acc = np.zeros((rows, HEAD_DIM), dtype=FP32)
    zero_p = np.zeros(rows, dtype=FP32)
    zero_v = np.zeros((rows, HEAD_DIM), dtype=FP32)
    with np.errstate(over="ignore", invalid="ignore", under="ignore"):
        for tokens in groups:
            group_scores = scores[:, tokens]
            group_visible = visible[:, tokens]
            new_peak = np.maximum(peak, np.max(group_scores, axis=1))

            # Rescale factor, zero for a row without history
            alpha = np.where(seen, exp2_fp32(flush(peak - np.where(seen, new_peak, FP32(0.0)))),
                             FP32(0.0))
            probs = [np.where(group_visible[:, j], exp2_fp32(flush(group_scores[:, j] - new_peak)),
                              FP32(0.0)) for j in range(len(tokens))]
            probs += [zero_p] * (GROUP_TOKENS - len(tokens))

            # Update the sum of weights in pairs
            pair_sum = flush(flush(probs[0] + probs[1]) + flush(probs[2] + probs[3]))
            total = flush(flush(total * alpha) + pair_sum)

            # Weigh the value rows, dropping masked tokens after the multiply
            products = [np.where(group_visible[:, j, np.newaxis],
                                 flush(probs[j][:, np.newaxis] * values[tokens[j]][np.newaxis, :]),
                                 FP32(0.0)) for j in range(len(tokens))]
            products += [zero_v] * (GROUP_TOKENS - len(tokens))
            weighted = flush(flush(products[0] + products[1]) + flush(products[2] + products[3]))
            rescaled = np.where(seen[:, np.newaxis], flush(acc * alpha[:, np.newaxis]), FP32(0.0))
            acc = flush(rescaled + weighted)

            peak = new_peak
            seen = seen | np.any(group_visible, axis=1)

        # Normalize by the rounded reciprocal of the sum, zero for a row that saw nothing
        reciprocal = np.where(total > 0, (1.0 / total.astype(np.float64)).astype(FP32), FP32(0.0))
        output = flush(acc * reciprocal[:, np.newaxis])
    return output.astype(BF16)



def compare_model(paths):
    """Print how closely the engine's outputs follow the FP32 model and how far each is from float64."""
    for path in paths:
        dump = load_dump(path)
        exact = attention(dump["query"], dump["key_prefix"], dump["value_prefix"],
                          dump["key_nodes"], dump["value_nodes"], dump["parents"],
                          dump["grp"], dump["scale"])
        model = fp32_model(dump)
        same = model.view(np.uint16) == dump["output"].view(np.uint16)
        apart = np.abs(model.astype(np.float64) - dump["output"].astype(np.float64))
        apart = apart / bf16_ulp(model.astype(np.float64))
        _, got_error = score(dump["output"], exact)
        _, model_error = score(model, exact)
        print(f"golden: {path.stem} L={dump['prefix']} nodes={dump['nodes']} grp={dump['grp']}: "
              f"{int(np.count_nonzero(same))}/{same.size} elements equal the FP32 model, "
              f"at most {float(np.max(apart)):.2f} ulp apart; worst against float64 "
              f"{float(np.max(got_error)):.2f} ulp for the engine, "
              f"{float(np.max(model_error)):.2f} ulp for the model, beyond {FAR_ULPS:g} ulp "
              f"{int(np.count_nonzero(got_error > FAR_ULPS))} and "
              f"{int(np.count_nonzero(model_error > FAR_ULPS))}")
    return True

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

    # Check that a far element is kept only on the model's value, and a changed bit against a twin
    prefix, nodes, grp = 64, 8, 2
    parents = np.array([-1] + [int(generator.integers(0, node)) for node in range(1, nodes)])
    dump = dict(prefix=prefix, nodes=nodes, grp=grp, scale=float(np.float32(0.125)),
                parents=parents, query=random_bf16(generator, nodes * grp),
                key_prefix=random_bf16(generator, prefix),
                value_prefix=random_bf16(generator, prefix),
                key_nodes=random_bf16(generator, nodes), value_nodes=random_bf16(generator, nodes))
    exact = attention(dump["query"], dump["key_prefix"], dump["value_prefix"], dump["key_nodes"],
                      dump["value_nodes"], parents, grp, dump["scale"])
    dump["output"] = fp32_model(dump)
    open_rows = np.zeros(nodes * grp, dtype=bool)
    _, error = score(dump["output"], exact)
    clean = far_elements("model", dump, exact, error, open_rows)
    moved = dict(dump, output=dump["output"].copy())
    moved["output"][3, 5] = BF16(float(exact[3, 5]) + 64 * float(bf16_ulp(exact[3:4, 5])[0]))
    _, error = score(moved["output"], exact)
    astray = far_elements("moved", moved, exact, error, open_rows)
    if clean != (0, 0, 0) or astray != (1, 0, 1):
        print(f"golden: FAIL far elements of the model {clean} and of a moved element {astray}")
        ok = False
    if not compare_twin([("model", dump)], [("twin", dump)]) or \
            compare_twin([("moved", moved)], [("twin", dump)]) or \
            compare_twin([("model", dump)], [("other", dict(dump, scale=0.25))]):
        print("golden: FAIL the twin comparison passed a changed output or an unmatched twin")
        ok = False
    print(f"golden: {'PASS' if ok else 'FAIL'} self-test of far elements and twins")
    return ok


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    scorer = commands.add_parser("score", help="score the TREE dumps of one test run")
    scorer.add_argument("folder", type=pathlib.Path)
    scorer.add_argument("--expect", type=int, help="number of dumps the run must have left")
    scorer.add_argument("--twin", type=pathlib.Path,
                        help="folder of a run of the same jobs whose outputs must be equal bit for bit")
    modeller = commands.add_parser("model", help="compare dumps with the FP32 model of the arithmetic")
    modeller.add_argument("dumps", type=pathlib.Path, nargs="+")
    checker = commands.add_parser("selftest", help="check the ulp rule and the scorer")
    checker.add_argument("--seed", type=int, default=1)
    arguments = parser.parse_args()

    if arguments.command == "score":
        try:
            ok = score_directory(arguments.folder, arguments.expect, arguments.twin)
        except (OSError, ValueError) as error:
            print(f"golden: FAIL {error}")
            ok = False
    elif arguments.command == "model":
        ok = compare_model(arguments.dumps)
    else:
        ok = self_test(arguments.seed)
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
