#!/usr/bin/env python3
"""Write the speculative-decoding cycle command files of dv/tests/cases."""

import argparse
import pathlib
import random


def hex40(value):
    text = f"{value:010x}"
    return f"0x{text[:2]}_{text[2:6]}_{text[6:]}"


def window(tenant):
    return 0x40_2000_0000 + 0x2000_0000 * ((tenant - 3) % 16)


def random_tree(rng, nodes):
    parents = [-1]
    for node in range(1, nodes):
        # Draw from the last few nodes half of the time, for deeper chains
        low = max(0, node - 4) if rng.random() < 0.5 else 0
        parents.append(rng.randint(low, node - 1))
    return parents


def accepted_path(rng, parents):
    # Take a root-to-node chain, cut short or empty now and then
    roll = rng.random()
    if roll < 0.1:
        return []
    node = rng.randrange(len(parents))
    chain = []
    while node >= 0:
        chain.append(node)
        node = parents[node]
    chain.reverse()
    if roll < 0.25:
        chain = chain[: rng.randint(1, len(chain))]
    return chain


def tree_size(rng):
    nodes = rng.choice([1, 2, 3, 7, 12, 16, 23, 31, 40, 64])
    grp = rng.choice([g for g in (1, 2, 4, 8) if nodes * g <= 64])
    return nodes, grp


class Tenant:
    """One tenant's winning beam, its spare sequence number and its buffers."""

    def __init__(self, tenant, main, spare, prefix):
        self.tenant = tenant
        self.main = main
        self.spare = spare
        self.prefix = prefix
        self.length = 0

    def area(self, round_number):
        return window(self.tenant) + 0x0400_0000 + 0x0010_0000 * round_number

    def start(self):
        base = window(self.tenant)
        self.length = self.prefix
        return [
            f"data addr={hex40(base)} rows={self.prefix}",
            f"data addr={hex40(base + 0x0100_0000)} rows={self.prefix}",
            f"SEQ_NEW ten={self.tenant} seq={self.main}",
            f"APPEND seq={self.main} tok={self.prefix} k={hex40(base)} v={hex40(base + 0x0100_0000)} expect=OK",
        ]

    def tree(self, rng, round_number, seq, index):
        area = self.area(round_number) + 0x4_0000 * index
        nodes, grp = tree_size(rng)
        parents = random_tree(rng, nodes)
        lines = [
            f"parents addr={hex40(area)} list={','.join(str(p) for p in parents)}",
            f"data addr={hex40(area + 0x1000)} rows={nodes * grp}",
            f"data addr={hex40(area + 0x8000)} rows={nodes}",
            f"data addr={hex40(area + 0xC000)} rows={nodes}",
            f"TREE seq={seq} nodes={nodes} grp={grp} par={hex40(area)} q={hex40(area + 0x1000)} "
            f"kn={hex40(area + 0x8000)} vn={hex40(area + 0xC000)} out={hex40(area + 0x1_0000)} expect=OK",
        ]
        path = accepted_path(rng, parents)
        lines.append(f"ACCEPT seq={seq} path={','.join(str(n) for n in path)} expect=OK")
        return lines, len(path)

    def append(self, rng, round_number, seq, index):
        area = self.area(round_number) + 0x2_0000 + 0x2000 * index
        tokens = rng.randint(1, 3)
        return [
            f"data addr={hex40(area)} rows={tokens}",
            f"data addr={hex40(area + 0x1000)} rows={tokens}",
            f"APPEND seq={seq} tok={tokens} k={hex40(area)} v={hex40(area + 0x1000)} expect=OK",
        ], tokens

    def first_half(self, rng, round_number):
        lines = [f"# tenant {self.tenant} round {round_number}: seq {self.main}, beam {self.spare}"]
        tree, accepted = self.tree(rng, round_number, self.main, 0)
        lines += tree
        bonus, tokens = self.append(rng, round_number, self.main, 0)
        lines += bonus
        lines.append(f"FORK seq={self.main} new={self.spare} expect=OK")
        self.length += accepted + tokens
        return lines

    def second_half(self, rng, round_number):
        # The first write to the shared partial page copies it: an APPEND or the draft rows of a
        # TREE, on either beam
        roll = rng.random()
        lines = []
        if roll < 0.4:
            lines, _ = self.append(rng, round_number, self.spare, 1)
            if rng.random() < 0.5:
                tree, _ = self.tree(rng, round_number, self.spare, 1)
                lines += tree
        else:
            first = self.spare if roll < 0.7 else self.main
            tree, accepted = self.tree(rng, round_number, first, 1)
            lines += tree
            if first == self.main:
                self.length += accepted
            bonus, _ = self.append(rng, round_number, self.spare, 1)
            lines += bonus
        loser = self.main if rng.random() < 0.5 else self.spare
        lines.append(f"FREE seq={loser} expect=OK")
        if loser == self.main:
            self.main, self.spare = self.spare, self.main
        return lines

    def checks(self):
        return [
            f"expect seq={self.main} pages=1",
            f"reg read USED ten={self.tenant} expect=model",
        ]


def cycle_case(name, title, seed, tenants, rounds, memory, lite=None, changes=None, settings=(), prefix=(20, 140)):
    rng = random.Random(seed)
    lines = [f"# {title}", "# Generated by dv/scripts/spec_cases.py, do not edit", f"seed {seed}"]
    lines.append("pool pages=512")
    lines += list(settings)
    lines += memory
    if lite:
        lines.append(lite)
    lines.append("")
    players = [Tenant(tenant, 200 + 2 * index, 201 + 2 * index, rng.randint(*prefix))
               for index, tenant in enumerate(tenants)]
    for player in players:
        lines += player.start()
    lines += ["wait", ""]

    for round_number in range(rounds):
        if changes and round_number in changes:
            lines += [changes[round_number], ""]
        for player in players:
            lines += player.first_half(rng, round_number)
        if round_number == 0:
            # Every page of a fresh fork has two sharers
            lines.append("wait")
            lines += [f"expect seq={player.main} pages=2" for player in players]
        for player in players:
            lines += player.second_half(rng, round_number)
        lines.append("wait")
        for player in players:
            lines += player.checks()
        lines.append("")
    lines.append("check")
    return name, "\n".join(lines) + "\n"


def cases():
    yield cycle_case(
        "spec_cycle_tenants",
        "Speculative cycles of four tenants, two of them on small rings: TREE, ACCEPT of a chain, APPEND, "
        "FORK, FREE of a beam",
        seed=301, tenants=[3, 4, 5, 6], rounds=3, prefix=(20, 80),
        settings=["tenant 3 sq=8 cq=4", "tenant 4 sq=4 cq=8"],
        memory=["mem read=20..200 write=10..150 rstall=10 interleave=on reorder=on"])
    yield cycle_case(
        "axi_ready_order",
        "Speculative cycles of three tenants with whole read bursts returned as they fall due, "
        "spread latencies, backpressure on every channel and write responses in any order",
        seed=302, tenants=[0, 7, 12], rounds=3, prefix=(20, 80),
        memory=["mem read=1..900 write=1..700 rstall=20 arstall=25 awstall=25 wstall=25 "
                "interleave=off rorder=ready reorder=on"],
        lite="lite stall=30",
        changes={2: "mem read=300..900 write=200..700 rstall=40 arstall=50 awstall=50 wstall=50"})
    yield cycle_case(
        "axi_write_handshakes",
        "Speculative cycles of two tenants against a memory that takes a write address only after "
        "its first data beat, then one that takes write data only after its address",
        seed=305, tenants=[1, 8], rounds=4,
        memory=["mem read=5..150 write=5..150 rstall=10 wstall=20 awwait=data interleave=on reorder=on"],
        changes={2: "mem awwait=none wwait=address awstall=30 wstall=0"})


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=str(pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases"))
    arguments = parser.parse_args()
    for name, text in cases():
        path = pathlib.Path(arguments.out) / f"{name}.cmd"
        path.write_text(text)
        print(f"spec_cases: wrote {path}")


if __name__ == "__main__":
    main()
