#!/usr/bin/env python3
"""Ring halt, ring enable and STATUS.IDLE cases"""
import argparse
from pathlib import Path

SQ_BASE = 0x40_0100_0000
CQ_BASE = 0x40_0180_0000
WINDOW = 0x41_C000_0000
K_ROWS = WINDOW
V_ROWS = WINDOW + 0x10_0000
DESCRIPTOR = 64
RING = 16


def address(value):
    text = f"{value:010x}"
    return f"0x{text[:2]}_{text[2:6]}_{text[6:]}"


def entry_range(slot):
    low = SQ_BASE + DESCRIPTOR * (slot % RING)
    return f"{address(low)}..{address(low + DESCRIPTOR)}"


def cq_range():
    return f"{address(CQ_BASE)}..{address(CQ_BASE + 16 * RING)}"


def rows(token):
    return f"k={address(K_ROWS + 256 * token)} v={address(V_ROWS + 256 * token)}"


def operand_data(count):
    return [f"data addr={address(K_ROWS)} rows={count}", f"data addr={address(V_ROWS)} rows={count}"]


def pad(slot, target, seq):
    """APPENDs of one token on a live sequence that move the ring's tail to the target slot"""
    count = (target - slot) % RING
    if not count:
        return [], slot
    lines = [f"APPEND seq={seq} tok=1 {rows(0)} expect=OK" for _ in range(count)] + ["wait"]
    return lines, slot + count


def halt_in_decode():
    lines = [
        "# A descriptor read that fails while the entry before it is in decode, eight commands in one doorbell",
        "seed 303",
        "tenant 0 sq=16 cq=16",
        "mem read=20..60 write=20..60 interleave=on",
        "",
    ]
    lines += operand_data(64)
    lines += ["", "# Sequence 99 takes the APPENDs that move the ring to each entry", "SEQ_NEW ten=0 seq=99", "wait"]
    slot = 1

    # Hold entries 0 and 1, then let them go a set gap apart, from every slot of the ring
    gaps = {"SEQ_NEW": (-2, 0, 3, 6, 9), "APPEND": (0, 4, 8)}
    for form in ("SEQ_NEW", "APPEND"):
        for gap in gaps[form]:
            for base in range(RING):
                padding, slot = pad(slot, base, 99)
                first, second = entry_range(slot), entry_range(slot + 1)
                order = f"entry 1 released {gap} cycles after it" if gap >= 0 else f"entry 1 released {-gap} cycles before it"
                lines += [
                    "",
                    f"# Entry 0 a{'n' if form == 'APPEND' else ''} {form} at slot {base}, the failing {order}",
                ]
                lines += padding
                lines += [
                    "port hold ten=0",
                    f"hold read range={first}",
                    f"hold read range={second}",
                    f"error read range={second} count=1",
                ]
                fresh = list(range(100, 108))
                if form == "APPEND":
                    lines.append(f"APPEND seq=99 tok=1 {rows(1)} expect=OK")
                    fresh = fresh[:7]
                lines += [f"SEQ_NEW ten=0 seq={seq} expect=OK" for seq in fresh]
                releases = [f"hold release range={first}", f"hold release range={second}"]
                if gap < 0:
                    releases.reverse()
                lines += [
                    "port release ten=0",
                    f"wait read range={first},{second}",
                    "mem read=30..30 interleave=off",
                    releases[0],
                ]
                if gap:
                    lines.append(f"wait cycles={abs(gap)}")
                lines += [
                    releases[1],
                    "mem read=20..60 interleave=on",
                    "wait cycles=600",
                    "reg read RING_STATUS ten=0 mask=0xf expect=3",
                    "reg write RING_CTRL ten=0 value=3",
                    "wait ten=0",
                ]
                lines += [f"FREE seq={seq} expect=OK" for seq in fresh] + ["wait"]
                slot += 8 + len(fresh)

    # The failing input as first seen, with latencies drawn at random
    for round_index in range(8):
        second = entry_range(slot + 1)
        lines += [
            "",
            f"# Random latencies, round {round_index + 1}: the read of entry 1 fails",
            "port hold ten=0",
            f"error read range={second} count=1",
        ]
        lines += [f"SEQ_NEW ten=0 seq={seq} expect=OK" for seq in range(100, 108)]
        lines += [
            "port release ten=0",
            f"wait read range={second}",
            "wait cycles=600",
            "reg read RING_STATUS ten=0 mask=0xf expect=3",
            "reg write RING_CTRL ten=0 value=3",
            "wait ten=0",
        ]
        lines += [f"FREE seq={seq} expect=OK" for seq in range(100, 108)] + ["wait"]
        slot += 16
    lines += ["", "check"]
    return lines


def halt_after_completion():
    lines = [
        "# A completion write that fails while the next commands of the ring are in decode, four APPENDs in one "
        "doorbell",
        "seed 304",
        "tenant 0 sq=16 cq=16",
        "mem read=5..30 write=5..30",
        "",
    ]
    lines += operand_data(128)
    lines += ["", "SEQ_NEW ten=0 seq=1", "SEQ_NEW ten=0 seq=2", "SEQ_NEW ten=0 seq=3", "SEQ_NEW ten=0 seq=4", "wait"]
    slot = 4
    token = 0

    def appends(same):
        nonlocal token
        result = []
        for index in range(4):
            result.append(f"APPEND seq={1 if same else 1 + index} tok=1 {rows(token)} expect=OK")
            token += 1
        return result

    def clear_halt():
        return [
            "wait cycles=600",
            "reg read RING_STATUS ten=0 mask=0xf expect=5",
            "reg write RING_CTRL ten=0 value=3",
            "wait ten=0",
        ]

    # The failing input as first seen, with B responses at a fixed latency
    for same in (True, False):
        for latency in (1, 4, 16):
            where = "on one sequence" if same else "on four sequences"
            lines += [
                "",
                f"# Four APPENDs {where}, the first completion write fails, B responses after {latency} cycles",
                f"mem write={latency}..{latency}",
                f"error write range={cq_range()} count=1",
                "port hold ten=0",
            ]
            lines += appends(same)
            lines += ["port release ten=0", f"wait write range={cq_range()}"]
            lines += clear_halt()
            lines.append("mem write=5..30")
            slot += 4

    # Hold the second descriptor and the failing B response, then let them go a set gap apart
    for same in (True, False):
        for descriptor_first in (True, False):
            for gap in range(0 if descriptor_first else 1, 13):
                where = "one sequence" if same else "four sequences"
                first, then = ("entry 1", "the failed B response") if descriptor_first else ("the failed B response", "entry 1")
                padding, slot = pad(slot, slot + 1, 1)
                second = entry_range(slot + 1)
                lines += [
                    "",
                    f"# Four APPENDs on {where} from slot {slot % RING}, {then} released {gap} cycles after {first}",
                ]
                lines += padding
                lines += [
                    f"hold read range={second}",
                    f"hold write range={cq_range()}",
                    f"error write range={cq_range()} count=1",
                    "port hold ten=0",
                ]
                lines += appends(same)
                releases = [f"hold release range={second}", f"hold release range={cq_range()}"]
                if not descriptor_first:
                    releases.reverse()
                lines += [
                    "port release ten=0",
                    f"wait read range={second}",
                    f"wait write range={cq_range()}",
                    "mem read=30..30 write=30..30",
                    releases[0],
                ]
                if gap:
                    lines.append(f"wait cycles={gap}")
                lines += [releases[1], "mem read=5..30 write=5..30"]
                lines += clear_halt()
                slot += 4
    lines += ["", "check"]
    return lines


def ring_off_in_decode():
    lines = [
        "# RING_CTRL.ENABLE cleared 0 to 50 cycles after a doorbell of eight commands and set again 400 cycles later",
        "seed 305",
        "tenant 0 sq=16 cq=16",
        "mem read=5..40 write=5..40",
        "",
    ]
    lines += operand_data(1)
    lines += ["", "# Sequence 99 takes the APPENDs that move the ring by one entry a round", "SEQ_NEW ten=0 seq=99", "wait"]
    slot = 1
    for delay in range(51):
        kind = "SEQ_NEW" if delay % 2 == 0 else "FREE"
        padding, slot = pad(slot, slot + 1, 99)
        lines += ["", f"# Eight {kind}s from slot {slot % RING}, the ring turned off {delay} cycles after the doorbell is sent"]
        lines += padding
        lines.append("port hold ten=0")
        for seq in range(100, 108):
            lines.append(f"SEQ_NEW ten=0 seq={seq} expect=OK" if kind == "SEQ_NEW" else f"FREE seq={seq} expect=OK")
        lines.append("port release ten=0")
        if delay:
            lines.append(f"wait cycles={delay}")
        lines += [
            "reg write RING_CTRL ten=0 value=0",
            "wait cycles=400",
            "reg write RING_CTRL ten=0 value=1",
            "wait ten=0",
        ]
        slot += 8
    lines += ["", "check"]
    return lines


# Command, and the cycles from SQ_HEAD passing it to the write of CTRL
IDLE_ROUNDS = [
    ("APPEND seq=1 tok=20", 0),
    ("FORK seq=1 new=2", 100),
    ("APPEND seq=2 tok=7", 300),
    ("FREE seq=2", 0),
    ("APPEND seq=1 tok=48", 300),
    ("FORK seq=1 new=3", 50),
    ("APPEND seq=3 tok=20", 200),
    ("FREE seq=3", 150),
    ("APPEND seq=1 tok=33", 150),
    ("FORK seq=1 new=4", 250),
    ("APPEND seq=4 tok=1", 0),
    ("FREE seq=4", 250),
]


def idle_after_taken():
    lines = [
        "# STATUS.IDLE after CTRL.ENABLE is cleared while a command taken from the ring still runs",
        "seed 306",
        "",
    ]
    lines += operand_data(256)
    lines += ["", "SEQ_NEW ten=0 seq=1", f"APPEND seq=1 tok=40 {rows(0)}", "wait", "", "mem read=200..500 write=200..500"]
    token = 40
    for command, delay in IDLE_ROUNDS:
        opcode = command.split()[0]
        if opcode == "APPEND":
            count = int(command.split("tok=")[1])
            command = f"{command} {rows(token)}"
            token += count
        lines += [
            "",
            f"# {command.split(' k=')[0]}, CTRL cleared {delay} cycles after SQ_HEAD passes it",
            f"{command} expect=OK",
            "wait fetched ten=0",
        ]
        if delay:
            lines.append(f"wait cycles={delay}")
        lines += ["reg write CTRL value=0", "port idle fetched=1", "wait"]
    lines += ["", "check"]
    return lines


def idle_with_rung_commands():
    lines = [
        "# STATUS.IDLE after CTRL.ENABLE is cleared in the cycle after a doorbell of eight commands",
        "seed 307",
        "mem read=20..60 write=20..60",
        "",
    ]
    lines += operand_data(64)
    rounds = [
        ("eight SEQ_NEWs", [f"SEQ_NEW ten=0 seq={seq}" for seq in range(10, 18)], 0),
        ("eight APPENDs on eight sequences", [f"APPEND seq={seq} tok=2 {rows(2 * (seq - 10))}" for seq in range(10, 18)], 0),
        ("eight APPENDs on one sequence", [f"APPEND seq=10 tok=1 {rows(16 + index)}" for index in range(8)], 0),
        ("eight FORKs", [f"FORK seq=10 new={seq}" for seq in range(20, 28)], 0),
        ("eight FREEs", [f"FREE seq={seq}" for seq in range(20, 28)], 0),
        ("eight SEQ_NEWs, CTRL cleared 30 cycles after the doorbell", [f"SEQ_NEW ten=0 seq={seq}" for seq in range(30, 38)], 30),
        ("eight FREEs, CTRL cleared 80 cycles after the doorbell", [f"FREE seq={seq}" for seq in range(30, 38)], 80),
    ]
    for title, commands, delay in rounds:
        lines += ["", f"# {title[0].upper()}{title[1:]}", "port hold ten=0"]
        lines += [f"{command} expect=OK" for command in commands]
        lines.append("port release ten=0")
        if delay:
            lines.append(f"wait cycles={delay}")
        lines += ["reg write CTRL value=0", "port idle untaken=1", "wait"]
    lines += ["", "check"]
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="dv/tests/cases")
    args = parser.parse_args()
    out = Path(args.out)
    note = "# Generated by dv/scripts/ring_cases.py\n"
    cases = (
        ("ring_halt_in_decode", halt_in_decode()),
        ("ring_halt_completion_in_decode", halt_after_completion()),
        ("ring_off_in_decode", ring_off_in_decode()),
        ("idle_after_taken", idle_after_taken()),
        ("idle_with_rung_commands", idle_with_rung_commands()),
    )
    for name, lines in cases:
        path = out / f"{name}.cmd"
        path.write_text(note + "\n".join(lines) + "\n")
        print(f"ring_cases: wrote {path}")


if __name__ == "__main__":
    main()
