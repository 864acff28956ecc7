#!/usr/bin/env python3
"""Access attribute cases"""
import argparse
import random
from pathlib import Path

# Tenant, window, parent and child sequence, prefix tokens, nodes, group
TENANTS = [
    (0, 0x41_C000_0000, 0, 200, 16, 4),
    (1, 0x41_E000_0000, 2, 240, 12, 5),
    (2, 0x42_0000_0000, 4, 180, 16, 3),
    (3, 0x40_2000_0000, 6, 220, 8, 8),
    (4, 0x40_4000_0000, 8, 260, 16, 4),
]

REGISTERS = ["ATTR_OPERAND", "ATTR_TABLE", "ATTR_SAVE", "ATTR_RING", "ATTR_CPL", "ATTR_URGENT"]

# PROT, CACHE and QOS of each class, every field distinct
DISTINCT = {
    "ATTR_OPERAND": 0x125,
    "ATTR_TABLE": 0x236,
    "ATTR_SAVE": 0x347,
    "ATTR_RING": 0x561,
    "ATTR_CPL": 0x672,
    "ATTR_URGENT": 0xF00,
}


def address(value):
    text = f"{value:010x}"
    return f"0x{text[:2]}_{text[2:6]}_{text[6:]}"


def operands(window, tokens, nodes, group):
    base = window + 0x1000_0000
    return [
        f"data addr={address(window)} rows={tokens}",
        f"data addr={address(window + 0x100_0000)} rows={tokens}",
        f"parents addr={address(base)} nodes={nodes} shape=random",
        f"data addr={address(base + 0x1000)} rows={nodes * group}",
        f"data addr={address(base + 0x8000)} rows={nodes}",
        f"data addr={address(base + 0xC000)} rows={nodes}",
    ]


def tree(child, window, nodes, group, out_offset):
    base = window + 0x1000_0000
    return (
        f"TREE seq={child} nodes={nodes} grp={group} par={address(base)} q={address(base + 0x1000)} "
        f"kn={address(base + 0x8000)} vn={address(base + 0xC000)} out={address(base + out_offset)} expect=OK"
    )


def classes_case():
    lines = [
        "# Distinct attributes for every access class over a serving step of five tenants on four contexts",
        "seed 83",
        "mem read=5..20 write=5..20",
        "",
        "# Give every class its own PROT, CACHE and QOS",
    ]
    lines += [f"reg write {name} value=0x{value:08x}" for name, value in DISTINCT.items()]
    lines += [f"reg read {name} expect=0x{value:08x}" for name, value in DISTINCT.items()]

    # Build and fork a prefix per tenant
    lines += ["", "# Build and fork a prefix per tenant"]
    for tenant, window, seq, tokens, nodes, group in TENANTS:
        tokens += 80
        lines += operands(window, tokens, nodes, group)
        lines += [
            f"SEQ_NEW ten={tenant} seq={30 + seq}",
            f"APPEND seq={30 + seq} tok={tokens} k={address(window)} v={address(window + 0x100_0000)}",
            f"FORK seq={30 + seq} new={31 + seq}",
        ]
    lines.append("wait")

    # Run five trees at once on slow memory, so that one job is spilled and filled
    lines += ["", "# Run five trees at once, so that one job is spilled and filled", "mem read=100..300 write=100..300 rstall=10"]
    lines += [tree(31 + seq, window, nodes, group, 0x2_0000) for _, window, seq, _, nodes, group in TENANTS]
    lines.append("wait")

    lines += ["", "# Accept a path and free the parents", "mem read=5..20 write=5..20"]
    for _, _, seq, _, _, _ in TENANTS:
        lines += [f"ACCEPT seq={31 + seq} path=0,1 expect=OK", f"FREE seq={30 + seq} expect=OK"]
    lines += [
        "wait",
        "reg read SPILL_COUNT",
        "reg read FILL_COUNT",
        "attr seen=OPERAND,TABLE,SAVE,RING,CPL,URGENT",
        "check",
    ]
    return lines


def random_value(name, rng):
    # Keep CACHE below 8, since a write with CACHE bit 7 set is refused (attr_cache_msb)
    qos = rng.randrange(16) << 8
    if name == "ATTR_URGENT":
        return qos
    return qos | rng.randrange(8) << 4 | rng.randrange(8)


def rewrites(count, rng):
    lines = []
    for _ in range(count):
        name = rng.choice(REGISTERS)
        lines += [f"reg write {name} value=0x{random_value(name, rng):08x}", f"wait cycles={rng.randrange(20, 400)}"]
    return lines


def changes_case(seed):
    rng = random.Random(seed)
    lines = [
        "# Access attribute registers rewritten while five tenants append, fork and run trees",
        "seed 84",
        "mem read=20..120 write=10..60 rstall=10 arstall=10",
        "lite stall=20",
        "",
        "# Lay out the operands",
    ]
    for _, window, _, tokens, nodes, group in TENANTS:
        lines += operands(window, tokens + 64, nodes, group)

    # Two rounds of serving steps with register writes between the commands
    children = []
    for round_index in range(2):
        lines += ["", f"# Round {round_index + 1} of serving steps, rewriting registers as they run"]
        for tenant, window, seq, tokens, nodes, group in TENANTS:
            parent = 40 + seq + 20 * round_index
            lines += [
                f"SEQ_NEW ten={tenant} seq={parent}",
                f"APPEND seq={parent} tok={tokens} k={address(window)} v={address(window + 0x100_0000)} expect=OK",
                f"FORK seq={parent} new={parent + 1} expect=OK",
                tree(parent + 1, window, nodes, group, 0x2_0000 + 0x1_0000 * round_index),
            ]
            lines += rewrites(2, rng)
        for _, window, seq, tokens, _, _ in TENANTS:
            parent = 40 + seq + 20 * round_index
            rows = 256 * tokens
            lines += [
                f"ACCEPT seq={parent + 1} path=0,1 expect=OK",
                f"APPEND seq={parent + 1} tok=40 k={address(window + rows)} v={address(window + 0x100_0000 + rows)} expect=OK",
                f"FREE seq={parent} expect=OK",
            ]
            lines += rewrites(1, rng)
            children.append(parent + 1)

    lines += [
        "",
        "# Refuse reserved bits and keep the old values",
        "reg write ATTR_TABLE value=0x00001000 resp=slverr",
        "reg write ATTR_URGENT value=0x00000001 resp=slverr",
        "reg write ATTR_OPERAND value=0x00000008 resp=slverr",
        "wait",
        "",
        "# Free every child under the values that stood",
    ]
    lines += [f"FREE seq={child} expect=OK" for child in sorted(children)]
    lines += ["wait", "attr seen=OPERAND,TABLE,RING,CPL,URGENT", "check"]
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="dv/tests/cases")
    parser.add_argument("--seed", type=int, default=5)
    args = parser.parse_args()
    out = Path(args.out)
    note = "# Generated by dv/scripts/attr_cases.py\n"
    for name, lines in (("attr_classes", classes_case()), ("attr_changes", changes_case(args.seed))):
        path = out / f"{name}.cmd"
        path.write_text(note + "\n".join(lines) + "\n")
        print(f"attr_cases: wrote {path}")


if __name__ == "__main__":
    main()
