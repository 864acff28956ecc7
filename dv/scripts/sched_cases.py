#!/usr/bin/env python3
"""Write the scheduler, spill and fill command files of dv/tests/cases."""

import argparse
import pathlib

SAVE_ALL = "0x40_0200_0000..0x40_0210_0000"
SQ_BASE = 0x40_0100_0000
SQ_STRIDE = 0x4_0000
SAVE_BASE = 0x40_0200_0000
SAVE_STRIDE = 0x1_0000
SAVE_BYTES = 33 * 1024
STINT_DEFAULT = 1536
# Cycles from the busy jobs' doorbells to the first newcomer's
NEWCOMER_WAIT = 20000


# Pages a visit of a long follower streams at STINT 0
FOLLOWER_PAGES = 8


def hex40(value):
    text = f"{value:010x}"
    return f"0x{text[:2]}_{text[2:6]}_{text[6:]}"


def window(tenant):
    return 0x40_2000_0000 + 0x2000_0000 * ((tenant - 3) % 16)


class Job:
    """One tenant's sequence, its prefix and the operands of one TREE."""

    def __init__(self, tenant, seq, prefix, nodes=64, grp=1, slot=0):
        self.tenant = tenant
        self.seq = seq
        self.prefix = prefix
        self.nodes = nodes
        self.grp = grp
        base = window(tenant)
        self.k = base
        self.v = base + 0x0400_0000
        operands = base + 0x1000_0000 + 0x0100_0000 * slot
        self.par = operands
        self.q = operands + 0x1000
        self.kn = operands + 0x8000
        self.vn = operands + 0xC000
        self.out = operands + 0x2_0000

    def data(self):
        lines = []
        if self.prefix:
            lines.append(f"data addr={hex40(self.k)} rows={self.prefix}")
            lines.append(f"data addr={hex40(self.v)} rows={self.prefix}")
        lines.append(f"parents addr={hex40(self.par)} nodes={self.nodes} shape=random")
        lines.append(f"data addr={hex40(self.q)} rows={self.nodes * self.grp}")
        lines.append(f"data addr={hex40(self.kn)} rows={self.nodes}")
        lines.append(f"data addr={hex40(self.vn)} rows={self.nodes}")
        return lines

    def create(self):
        lines = [f"SEQ_NEW ten={self.tenant} seq={self.seq}"]
        if self.prefix:
            lines.append(f"APPEND seq={self.seq} tok={self.prefix} k={hex40(self.k)} v={hex40(self.v)}")
        return lines

    def tree(self, extra=""):
        text = (f"TREE seq={self.seq} nodes={self.nodes} grp={self.grp} par={hex40(self.par)} "
                f"q={hex40(self.q)} kn={hex40(self.kn)} vn={hex40(self.vn)} out={hex40(self.out)}")
        return text + (" " + extra if extra else "")

    def accept(self, extra=""):
        return f"ACCEPT seq={self.seq} path=" + (" " + extra if extra else "")

    def save_range(self):
        low = SAVE_BASE + SAVE_STRIDE * self.tenant
        return f"{hex40(low)}..{hex40(low + SAVE_BYTES)}"

    def kn_range(self):
        return f"{hex40(self.kn)}..{hex40(self.kn + 256 * self.nodes)}"


def far_note(seq, row, dim, ulps):
    """Comment on an output element that the FP32 arithmetic leaves far from float64."""
    return [f"# Element {dim} of row {row} of seq {seq}'s output lies {ulps} ulps from float64. Its weighted",
            "# values cancel to about 1e-7 of their magnitude, and the FP32 model of the arithmetic gives",
            "# the same bits, spilled or not"]


def jobs_setup(jobs):
    lines = []
    for job in jobs:
        lines += job.data()
        lines += job.create()
    return lines


def long_followers(followers):
    """STINT 0 with visits of one page, and of FOLLOWER_PAGES for the followers' tenants.

    With at least five tenants backlogged, a tenant with pages left is then spilled during the
    long visit of the tenant after it in the round. That visit outlasts a fill and a spill, so the
    spill unit comes idle within it with a spilled tenant due and no context free, and the tenant
    just served is the resident whose next visit lies furthest ahead. A follower that is away
    forces the same spill while the round waits for its fill.
    """
    return ["stint value=0"] + [f"tenant {job.tenant} weight={FOLLOWER_PAGES}" for job in followers]


def setup(jobs):
    return jobs_setup(jobs) + ["wait"]


def reference_runs(jobs):
    """Run every job once, at most four at a time, so that no context is spilled."""
    lines = ["", "# Run each job once without spills, for the golden values and the later bit-for-bit checks",
             "repeats compare"]
    for first in range(0, len(jobs), 4):
        group = jobs[first:first + 4]
        lines += [job.tree("expect=OK") for job in group]
        lines += [job.accept("expect=OK") for job in group]
        lines.append("wait")
    return lines


def fairness(args, stint=None, quantum=None):
    jobs = [Job(tenant, 200 + tenant, args.fair_prefix) for tenant in range(16)]
    title = "# DR-13: 16 tenants at weights 1 to 4 backlogged with 64-row trees at 500-cycle latency"
    if stint is not None or quantum is not None:
        title += f", STINT {STINT_DEFAULT if stint is None else stint} and QUANTUM {quantum or 256}"
    lines = [title, "seed 70", "watchdog hang=3000000"]
    # Leave STINT at its reset value for the default
    if stint is not None and stint != STINT_DEFAULT:
        lines.append(f"stint value={stint}")
    if quantum is not None:
        lines.append(f"quantum value={quantum}")
    lines += [f"tenant {job.tenant} weight={1 + job.tenant % 4}" for job in jobs]
    lines += setup(jobs)
    lines += reference_runs(jobs)
    lines += ["", "# Keep every tenant backlogged and measure after a warm-up", "counters mark",
              "mem read=500..500 write=500..500 rstall=10"]
    lines += [job.tree("loop=2 expect=OK") for job in jobs]
    lines += [f"wait cycles={args.fair_warmup}", "fairness start tenants=0..15 interval=10000 window=200000 target=5",
              f"wait cycles={args.fair_measure}", "fairness stop", "loop stop", "wait",
              "counters expect spills=moved fills=moved unfilled=0", "check"]
    return lines


def newcomers_in_turn(busy, late, ring_after=(), tally=False):
    """Busy jobs in every context, then each newcomer measured from its doorbell in turn.

    The lines of ring_after come ahead of each newcomer's doorbell, and tally adds the per-tenant
    counter check over the whole run.
    """
    lines = ["", "tally mark"] if tally else [""]
    lines += ["counters mark", "mem read=500..500 write=500..500 rstall=10"]
    lines += [job.tree("expect=OK") for job in busy]
    lines.append(f"wait cycles={NEWCOMER_WAIT}")
    for job in late:
        lines += [f"# Tenant {job.tenant} has had no job, so it is newly backlogged", *ring_after,
                  "measure start max_cycles=2500", job.tree("expect=OK"), f"wait ten={job.tenant}",
                  "wait cycles=3000"]
    lines += ["wait"] + (["tally expect"] if tally else [])
    lines += ["counters expect spills=moved fills=moved unfilled=0", "check"]
    return lines


def start_latency(args):
    busy = [Job(tenant, 220 + tenant, args.busy_prefix) for tenant in range(4)]
    late = [Job(tenant, 220 + tenant, 64, nodes=16, grp=4) for tenant in range(4, 7)]
    lines = ["# DR-12: a newly backlogged tenant starts within 2,500 cycles while all four contexts are busy",
             "seed 71", "watchdog hang=1000000"]
    lines += setup(busy + late)
    return lines + newcomers_in_turn(busy, late)


def start_latency_cold_table(args):
    """As start_latency, with each newcomer's first block-table line evicted before its TREE.

    Line 0 of sequence q sits in cache set q mod 64, so seven other sequences whose line 0 falls
    in the same set push it out to memory. The newcomers' prefixes fill line 0 of their tables, so
    their scratch pages lie in line 1 and the first prefix page is the first access to line 0.
    """
    busy = [Job(tenant, 220 + tenant, args.busy_prefix) for tenant in range(4)]
    late = [Job(tenant, 220 + tenant, 256, nodes=16, grp=4) for tenant in range(4, 7)]
    filler = Job(7, 0, 16)
    lines = ["# S-9: a newly backlogged tenant whose first block-table line is not cached starts "
             "within 2,500 cycles while all four contexts are busy",
             "seed 71", "watchdog hang=1000000"]
    lines += setup(busy + late)
    lines += ["", "# Evict line 0 of every newcomer's table",
              f"data addr={hex40(filler.k)} rows=16", f"data addr={hex40(filler.v)} rows=16"]
    for job in late:
        for seq in range(job.seq % 64, 512, 64):
            if seq == job.seq:
                continue
            lines += [f"SEQ_NEW ten={filler.tenant} seq={seq}",
                      f"APPEND seq={seq} tok=16 k={hex40(filler.k)} v={hex40(filler.v)}"]
    lines.append("wait")
    return lines + newcomers_in_turn(busy, late)


def one_node_newcomer(args):
    busy = busy_jobs(args, 244)
    late = Job(4, 248, 64, nodes=1, grp=1)
    lines = [f"# The start of a newly backlogged tenant's one-node TREE of one head, rung {NEWCOMER_WAIT:,} cycles "
             "after the doorbells of four busy contexts' jobs, timed against 2,500 cycles",
             "seed 106", "watchdog hang=1000000"]
    lines += setup(busy + [late])
    return lines + newcomers_in_turn(busy, [late])


def short_jobs(args):
    jobs = [Job(tenant, 230 + tenant, 512) for tenant in range(3)]
    short = Job(3, 233, 16)
    lines = ["# DR-7: a tenant with short TREEs back to back takes no more than its weight share",
             "seed 72", "watchdog hang=2000000"]
    lines += setup(jobs + [short])
    lines += reference_runs(jobs + [short])
    lines += ["", "counters mark", "mem read=100..200 write=100..200 rstall=10"]
    lines += [job.tree("loop=2 expect=OK") for job in jobs + [short]]
    lines += ["wait cycles=50000",
              "fairness start tenants=0..3 upper=3 report=0,1,2 interval=10000 window=100000 target=5",
              f"wait cycles={args.short_measure}", "fairness stop", "loop stop", "wait",
              "counters expect spills=zero fills=zero", "check"]
    return lines


def few_rows(args):
    jobs = [Job(0, 240, 512), Job(1, 241, 512), Job(2, 242, 1024, nodes=1, grp=2), Job(3, 243, 1024, nodes=1, grp=2)]
    lines = ["# R2-5: jobs of two query rows take no more than their share against 64-row jobs",
             "seed 73", "watchdog hang=2000000"]
    lines += setup(jobs)
    lines += reference_runs(jobs)
    lines += ["", "counters mark", "mem read=100..200 write=100..200 rstall=10"]
    lines += [job.tree("loop=2 expect=OK") for job in jobs]
    lines += ["wait cycles=50000",
              "fairness start tenants=0..3 upper=2,3 report=0,1 rows=2:2,3:2 interval=10000 window=100000 target=5",
              f"wait cycles={args.short_measure}", "fairness stop", "loop stop", "wait",
              "counters expect spills=zero fills=zero", "check"]
    return lines


def blocked_rings(args):
    main = Job(0, 250, 8192)
    locked = Job(1, 251, 64, nodes=1, grp=1)
    halted = Job(2, 252, 16, nodes=4, grp=1)
    full = Job(3, 253, 16, nodes=4, grp=1)
    lock_tokens = 1024
    lock_k = window(1) + 0x0800_0000
    lock_v = window(1) + 0x0C00_0000
    sq2 = SQ_BASE + SQ_STRIDE * 2
    lines = ["# R2-4: halted, completion-full and lock-waiting rings do not throttle another tenant's stream",
             "seed 74", "mem read=10..40 write=10..40", "tenant 3 cq=4"]
    lines += setup([main, locked, halted, full])
    lines += [f"data addr={hex40(lock_k)} rows={lock_tokens}", f"data addr={hex40(lock_v)} rows={lock_tokens}"]
    lines += ["", "# Tenant 2 halts on a failed fetch of its TREE",
              f"error read range={hex40(sq2)}..{hex40(sq2 + 0x1000)} count=1",
              halted.tree("expect=OK"), "wait cycles=2000", "reg read RING_STATUS ten=2 mask=3 expect=3",
              "", "# Tenant 3 fills its completion ring and then queues a TREE",
              "cq hold ten=3", "SEQ_NEW ten=3 seq=300", "SEQ_NEW ten=3 seq=301", "SEQ_NEW ten=3 seq=302",
              "wait ten=3", full.tree("expect=OK"), "wait cycles=2000", "expect pending=1 ten=3",
              "", "# Tenant 0's tree runs while tenant 1's TREE waits behind an APPEND of its sequence",
              "mem read=500..500 write=500..500 rstall=10", "counters mark", "measure min_read_share=85",
              main.tree("expect=OK"),
              f"APPEND seq={locked.seq} tok={lock_tokens} k={hex40(lock_k)} v={hex40(lock_v)} expect=OK",
              locked.tree("expect=OK"), "wait ten=0", "counters expect spills=zero fills=zero",
              "", "# Release the blocked rings", "cq release ten=3", "reg write RING_CTRL ten=2 value=3",
              "wait", "expect errors=1", "check"]
    return lines


def spill_free_abort(args):
    jobs = [Job(tenant, 260 + tenant, 256) for tenant in range(7)]
    plain = [job.tree("expect=OK") for job in jobs[3:]]
    lines = ["# FREE of a spilled job's sequence, abort of a spilled job, and both together",
             "seed 75", "watchdog hang=1000000"]
    lines += setup(jobs)
    lines += ["", "# Seven tenants on four contexts, so that spills go on after one job fails",
              "counters mark", "mem read=100..200 write=100..200 rstall=10",
              jobs[0].tree("expect=OK"), jobs[1].tree("expect=AXI_ERROR"), jobs[2].tree("expect=AXI_ERROR")] + plain
    lines += ["", "# Free tenant 0's sequence once its job has been spilled",
              f"wait write range={jobs[0].save_range()} timeout=400000", f"FREE seq={jobs[0].seq} expect=OK",
              "", "# Free tenant 2's sequence after its spill, then fail its tree-token read",
              f"wait write range={jobs[2].save_range()} timeout=400000", f"FREE seq={jobs[2].seq} expect=OK",
              f"error read range={jobs[2].kn_range()} count=1 resp=slverr",
              "", "# Fail tenant 1's tree-token read after its job has been spilled",
              f"wait write range={jobs[1].save_range()} timeout=400000",
              f"error read range={jobs[1].kn_range()} count=1 resp=decerr",
              "wait", "expect errors=2", "counters expect spills=moved fills=moved unfilled=0..2", "check"]
    return lines


def spill_axi_error(args):
    jobs = [Job(tenant, 270 + tenant, 256) for tenant in range(5)]
    lines = ["# SLVERR and DECERR on a spill write and on a fill read: the job fails, the others go on",
             "seed 76", "watchdog hang=1000000"]
    lines += setup(jobs)
    lines += reference_runs(jobs)
    lines += ["mem read=100..200 write=100..200 rstall=10"]
    phases = [("write", "slverr"), ("read", "decerr"), ("write", "decerr"), ("read", "slverr")]
    for index, (kind, response) in enumerate(phases, start=1):
        what = "spill write" if kind == "write" else "fill read"
        lines += ["", f"# {response.upper()} on the first {what}", "counters mark",
                  f"error {kind} range={SAVE_ALL} count=1 resp={response}"]
        lines += [job.tree() for job in jobs]
        unfilled = 1 if kind == "write" else 0
        lines += ["wait", f"expect errors={index}", f"counters expect spills=moved unfilled={unfilled}"]
        lines += [job.accept("expect=OK") for job in jobs]
        lines += ["wait", "check"]
    return lines


def spill_reset(args):
    jobs = [Job(tenant, 280 + tenant, 256) for tenant in range(5)]
    step = Job(0, 290, 40, nodes=8, grp=2, slot=1)
    lines = ["# Reset while a spill write and while a fill read is in flight, then a serving step",
             "seed 77", "watchdog hang=1000000"]
    for trigger in ("write", "read"):
        what = "spill write" if trigger == "write" else "fill read"
        lines += [""]
        lines += setup(jobs)
        lines += ["mem read=100..200 write=100..200 rstall=10"]
        lines += [job.tree() for job in jobs]
        lines += [f"# Reset with a {what} outstanding",
                  f"wait {trigger} range={SAVE_ALL} timeout=400000", "reset cycles=3",
                  "mem read=1..4 write=1..4 rstall=0"]
        lines += ["# A serving step on the same sequence numbers"]
        lines += step.data()
        lines += [f"SEQ_NEW ten=0 seq={jobs[0].seq} expect=OK",
                  f"APPEND seq={jobs[0].seq} tok=40 k={hex40(step.k)} v={hex40(step.v)} expect=OK",
                  f"FORK seq={jobs[0].seq} new={step.seq} expect=OK",
                  Job(0, step.seq, 40, nodes=8, grp=2, slot=1).tree("expect=OK"),
                  f"ACCEPT seq={step.seq} path=0,2,5 expect=OK",
                  f"FREE seq={jobs[0].seq} expect=OK", f"FREE seq={step.seq} expect=OK", "wait", "check"]
        lines += [f"SEQ_NEW ten={job.tenant} seq={job.seq} expect=OK" for job in jobs[1:]]
        lines += ["wait"] + [f"FREE seq={job.seq} expect=OK" for job in jobs[1:]] + ["wait"]
    return lines


def spill_last_page(args):
    busy = [Job(tenant, 300 + tenant, args.busy_prefix) for tenant in range(1, 4)]
    victim = Job(0, 300, 256, nodes=16, grp=4)
    late = Job(4, 304, 64, nodes=16, grp=4)
    lines = ["# A tenant becomes owed service just as the victim issues its last pages",
             "seed 78", "watchdog hang=1000000"]
    lines += setup(busy + [victim, late])
    lines += reference_runs([victim, late])
    lines += ["", "counters mark", "mem read=300..500 write=300..500 rstall=10"]
    lines += far_note(301, 47, 124, 31.92)
    lines += [job.tree("expect=OK") for job in busy]
    for delay in (0, 150, 400):
        lines += ["", f"# Tenant 4's doorbell {delay} cycles after the read of the victim's last prefix page",
                  victim.tree("expect=OK"), f"wait read seq={victim.seq} block=last timeout=600000"]
        if delay:
            lines.append(f"wait cycles={delay}")
        lines += [late.tree("expect=OK"), "wait ten=0", "wait ten=4", victim.accept("expect=OK"),
                  late.accept("expect=OK"), "wait ten=0", "wait ten=4"]
    # The victim may be finalized rather than spilled, so only the balance is checked
    lines += ["wait", "counters expect unfilled=0", "check"]
    return lines


def busy_jobs(args, first_seq, rows=64):
    """Four streams of R-row jobs that keep every context busy."""
    nodes, grp = (64, 1) if rows == 64 else (rows, 1)
    return [Job(tenant, first_seq + tenant, args.busy_prefix, nodes=nodes, grp=grp) for tenant in range(4)]


def slow_memory():
    return "mem read=500..500 write=500..500 rstall=10"


def takeover_empty_prefix(args):
    busy = busy_jobs(args, 400)
    late = [Job(4, 404, 0, nodes=16, grp=4), Job(5, 405, 0, nodes=64, grp=1), Job(6, 406, 0, nodes=1, grp=64)]
    lines = ["# S-1: a newcomer with an empty prefix takes over a victim's context and has no page ahead of it",
             "seed 90", "watchdog hang=1000000"]
    lines += setup(busy + late)
    lines += ["", "tally mark", "counters mark", slow_memory()]
    lines += [job.tree("expect=OK") for job in busy]
    lines.append(f"wait cycles={NEWCOMER_WAIT}")
    for job in late:
        lines += [f"# Tenant {job.tenant}: {job.nodes} nodes of {job.grp} heads, its first page is its last",
                  job.tree("expect=OK"), f"wait ten={job.tenant}"]
    lines += ["wait", "tally expect", "counters expect spills=moved fills=moved unfilled=0", "check"]
    return lines


def takeover_spill_error(args, victim_rows, first_seq, seed, burst, response):
    busy = busy_jobs(args, first_seq, rows=victim_rows)
    late = [Job(4, first_seq + 4, 64, nodes=16, grp=4), Job(5, first_seq + 5, 64, nodes=16, grp=4)]
    where = "first burst (statistics)" if burst == 1 else f"burst {burst} (accumulator rows)"
    lines = [f"# S-1, S-2: {response.upper()} on the {where} of the spill of a {victim_rows}-row victim whose "
             "context a 64-row newcomer has taken over", f"seed {seed}", "watchdog hang=1000000"]
    lines += setup(busy + late)
    lines += ["", "counters mark", slow_memory()]
    # The victim is chosen by the engine, so its status is left to the error attribution
    lines += [job.tree() for job in busy]
    lines += [f"wait cycles={NEWCOMER_WAIT}",
              "# No context has been spilled yet, so the next save-area write is the victim's",
              "counters expect spills=zero fills=zero",
              f"error write range={SAVE_ALL} count={burst} resp={response}",
              late[0].tree("expect=OK"), "wait cycles=3000",
              "# A second newcomer makes the engine spill and fill again over the context of the first",
              late[1].tree("expect=OK"),
              "wait", "expect errors=1", "counters expect spills=moved unfilled=1", "check"]
    return lines


def takeover_spill_error_stats(args):
    return takeover_spill_error(args, 64, 410, 91, 1, "slverr")


def takeover_spill_error_rows(args):
    return takeover_spill_error(args, 16, 420, 92, 3, "decerr")


def takeover_malformed(args):
    busy = busy_jobs(args, 430)
    bad = Job(4, 434, 64, nodes=16, grp=4)
    late = Job(5, 435, 64, nodes=16, grp=4)
    roots = ",".join(["-1", "0", "0", "1", "2", "-1"] + [str(node - 1) for node in range(6, 16)])
    lines = ["# S-1: a newcomer that fails MALFORMED_TREE after its takeover leaves the victim's rows intact",
             "seed 93", "watchdog hang=1000000"]
    lines += setup(busy + [bad, late])
    lines += ["# Node 5 is a second root", f"parents addr={hex40(bad.par)} list={roots}"]
    lines += ["", "tally mark", "counters mark", slow_memory()]
    lines += [job.tree("expect=OK") for job in busy]
    lines += [f"wait cycles={NEWCOMER_WAIT}", bad.tree("expect=MALFORMED_TREE"), "wait cycles=4000",
              "# Another newcomer, so that the victim is filled again while contexts change hands",
              late.tree("expect=OK"),
              "wait", "tally expect", "counters expect spills=moved fills=moved unfilled=0", "check"]
    return lines


def takeover_rows(args, victim_rows, newcomers, first_seq, seed, text):
    busy = busy_jobs(args, first_seq, rows=victim_rows)
    late = [Job(4 + index, first_seq + 4 + index, 64, nodes=nodes, grp=grp) for index, (nodes, grp) in enumerate(newcomers)]
    lines = [f"# S-2: {text}", f"seed {seed}", "watchdog hang=1000000"]
    lines += setup(busy + late)
    lines += ["", "tally mark", "counters mark", slow_memory()]
    lines += [job.tree("expect=OK") for job in busy]
    lines.append(f"wait cycles={NEWCOMER_WAIT}")
    for job in late:
        lines += [f"# Tenant {job.tenant}: {job.nodes * job.grp} query rows", job.tree("expect=OK"),
                  "wait cycles=6000"]
    lines += ["wait", "tally expect", "counters expect spills=moved fills=moved unfilled=0", "check"]
    return lines


def takeover_rows_up(args):
    return takeover_rows(args, 16, [(16, 4), (64, 1)], 440, 94,
                         "16-row victims taken over by 64-row newcomers, whose rows 16 to 63 the spill never reads")


def takeover_rows_down(args):
    return takeover_rows(args, 64, [(16, 1), (1, 1)], 450, 95,
                         "64-row victims taken over by newcomers of 16 rows and of one row")


def blocked_newcomers(args):
    main = Job(0, 460, 2048)
    streams = [Job(tenant, 460 + tenant, 1024) for tenant in range(1, 4)]
    appended = Job(4, 464, 64, nodes=16, grp=4)
    full = Job(5, 465, 64, nodes=16, grp=4)
    plain = Job(6, 466, 16, nodes=4, grp=1)
    append_k = window(4) + 0x0800_0000
    append_v = window(4) + 0x0C00_0000
    lines = ["# S-3: TREEs that cannot dispatch mark no victim and do not hold the streams",
             "seed 96", "watchdog hang=2000000", "tenant 5 cq=4"]
    lines += setup([main] + streams + [appended, full, plain])
    lines += [f"data addr={hex40(append_k)} rows=2048", f"data addr={hex40(append_v)} rows=2048",
              "", "# Tenant 5 fills its completion ring", "cq hold ten=5",
              "SEQ_NEW ten=5 seq=470", "SEQ_NEW ten=5 seq=471", "SEQ_NEW ten=5 seq=472", "wait ten=5"]
    lines += ["", "# Four streams hold every context", slow_memory(), "counters mark",
              "measure min_read_share=85", main.tree("expect=OK")]
    lines += [job.tree("loop=2 expect=OK") for job in streams]
    lines += ["wait cycles=5000", "fairness start tenants=0..3 report=0,1,2,3 interval=2000 window=10000",
              "# Tenant 4's TREE waits behind a long APPEND on its sequence, tenant 5's behind a full ring",
              f"APPEND seq={appended.seq} tok=2048 k={hex40(append_k)} v={hex40(append_v)} expect=OK",
              appended.tree("expect=OK"), full.tree("expect=OK"),
              "# Tenant 6 rings for commands that need no context",
              f"APPEND seq={plain.seq} tok=16 k={hex40(plain.k)} v={hex40(plain.v)} expect=OK",
              plain.accept("expect=OK"),
              f"APPEND seq={plain.seq} tok=16 k={hex40(plain.k)} v={hex40(plain.v)} expect=OK",
              "wait cycles=25000", "expect pending=2 ten=4", "expect pending=1 ten=5",
              "# No victim was marked, so nothing has been spilled and every stream was served",
              "counters expect spills=zero fills=zero", "fairness stop",
              "", "# Release the blocked TREEs", "cq release ten=5", "loop stop", "wait",
              "counters expect unfilled=0", "check"]
    return lines


def two_newcomers(args):
    busy = busy_jobs(args, 480)
    late = [Job(4, 484, 64, nodes=16, grp=4), Job(5, 485, 64, nodes=16, grp=4)]
    lines = ["# S-4: two newly backlogged tenants ring 100 cycles apart while all four contexts are busy",
             "seed 97", "watchdog hang=1000000"]
    lines += setup(busy + late)
    lines += ["", "tally mark", "counters mark", slow_memory()]
    lines += [job.tree("expect=OK") for job in busy]
    lines += [f"wait cycles={NEWCOMER_WAIT}",
              "# Each start counts from the tenant's own doorbell",
              "measure start max_cycles=2500", late[0].tree("expect=OK"), "wait cycles=100",
              "measure start max_cycles=2500", late[1].tree("expect=OK"),
              "wait", "tally expect", "counters expect spills=moved fills=moved unfilled=0", "check"]
    return lines


def fill_newcomer(args):
    busy = [Job(tenant, 500 + tenant, args.busy_prefix // 2) for tenant in range(6)]
    late = Job(6, 506, 64, nodes=16, grp=4)
    lines = ["# S-8: a new tenant rings while a fill runs, with six tenants backlogged on the four contexts",
             "seed 103", "watchdog hang=1000000"]
    lines += setup(busy + [late])
    ring_after = ["# Ring as soon as a fill reads a save area", f"wait read range={SAVE_ALL} timeout=400000"]
    return lines + newcomers_in_turn(busy, [late], ring_after=ring_after, tally=True)


def out_range(job):
    return f"{hex40(job.out)}..{hex40(job.out + 256 * job.nodes * job.grp)}"


def q_range(job):
    return f"{hex40(job.q)}..{hex40(job.q + 256 * job.nodes * job.grp)}"


def victim_ends(args):
    longs = [Job(tenant, 490 + tenant, 256) for tenant in range(4)]
    shorts = [Job(tenant, 495 + tenant, 64, nodes=16, grp=4, slot=1) for tenant in range(4)]
    for job in shorts:
        job.k = window(job.tenant) + 0x0800_0000
        job.v = window(job.tenant) + 0x0C00_0000
    late = Job(4, 494, 64, nodes=16, grp=4)
    lines = ["# A job that ends while it is the victim marked for a newcomer, each of four tenants in turn",
             "seed 98", "watchdog hang=1000000"]
    lines += setup(longs + shorts + [late])
    lines += reference_runs(longs + shorts + [late])
    lines += far_note(495, 49, 88, 10.55)
    lines.append("mem read=300..500 write=300..500 rstall=10")
    for victim in shorts:
        others = [job for job in longs if job.tenant != victim.tenant]
        lines += ["", f"# Tenant {victim.tenant}'s job of five pages starts first and the other three have 17, so at",
                  "# one page a visit it issues its last page first. The first output write of every job is",
                  "# held, so that no job can retire",
                  "tally mark", "counters mark", f"hold write range={out_range(victim)}"]
        lines += [f"hold write range={out_range(job)}" for job in others]
        lines += [victim.tree("expect=OK"), f"wait read seq={victim.seq} block=0 timeout=200000"]
        lines += [job.tree("expect=OK") for job in others]
        lines += [f"wait write range={out_range(victim)} timeout=600000",
                  f"wait write range={','.join(out_range(job) for job in others)} timeout=600000",
                  "# Every job has issued its last page, so none may be spilled, and the victim's is oldest",
                  late.tree("expect=OK"), "wait fetched ten=4", "wait cycles=2000", "expect pending=1 ten=4",
                  "counters expect spills=zero fills=zero",
                  "# The marked job retires, and the newcomer sets up in its context while the others are held",
                  f"hold release range={out_range(victim)}", f"wait read range={q_range(late)} timeout=100000",
                  f"wait ten={victim.tenant}", "counters expect spills=zero fills=zero", "hold release", "wait"]
        lines += [job.accept("expect=OK") for job in [victim] + others + [late]]
        lines += ["wait", "tally expect", "counters expect spills=zero fills=zero unfilled=0"]
    lines.append("check")
    return lines


def fill_abort_free(args):
    """Tenants 0 and 2 stream a page a visit and each is followed by a long visit, so each is spilled
    every round and filled again."""
    freed, failed = (Job(tenant, 500 + tenant, 112, nodes=16, grp=2) for tenant in (0, 2))
    followers = [Job(tenant, 500 + tenant, 16 * FOLLOWER_PAGES * visits, nodes=16, grp=1)
                 for tenant, visits in ((1, 3), (3, 4))]
    others = [Job(tenant, 500 + tenant, 112, nodes=16, grp=2) for tenant in (4, 5)]
    jobs = sorted([freed, failed] + followers + others, key=lambda job: job.tenant)
    lines = ["# A job FREEd and a job aborted while their contexts are being filled",
             "seed 99", "watchdog hang=1000000"]
    lines += long_followers(followers)
    lines += jobs_setup(jobs)
    lines += ["wait", "", "tally mark", "counters mark", "mem read=40..80 write=40..80 rstall=5",
              "# The second read burst of tenant 2's save area is inside its first fill",
              f"error read range={failed.save_range()} count=2 resp=slverr beat=middle",
              "# The first read of tenant 0's save area starts a fill, and its data waits for the release",
              f"hold read range={freed.save_range()}"]
    lines += far_note(504, 23, 25, 27.08)
    lines += [job.tree("expect=AXI_ERROR" if job is failed else "expect=OK") for job in jobs]
    lines += ["", "# Free tenant 0's sequence while its fill waits for the save area",
              f"wait read range={freed.save_range()} timeout=400000", f"FREE seq={freed.seq} expect=OK",
              "wait fetched ten=0", "wait cycles=2000",
              "# The FREE waits for the job, which waits for its fill", "expect pending=2 ten=0",
              "hold release"]
    lines += [job.accept("expect=OK") for job in jobs if job is not freed and job is not failed]
    lines += ["wait", "expect errors=1", f"tally expect spilled={freed.tenant},{failed.tenant}",
              "counters expect spills=moved fills=moved unfilled=0", "check"]
    return lines


def spill_errors_stint(args):
    jobs = [Job(tenant, 510 - tenant, 512) for tenant in range(6)]
    lines = ["# Errors on spill writes and fill reads with spills ahead and stints",
             "seed 100", "watchdog hang=1000000"]
    lines += setup(jobs)
    lines += ["mem read=100..200 write=100..200 rstall=10"]
    phases = [("SLVERR on the first spill write and DECERR on the first fill read",
               [f"error write range={SAVE_ALL} count=1 resp=slverr",
                f"error read range={SAVE_ALL} count=1 resp=decerr"], 1),
              ("DECERR on the middle beat of the third save-area read",
               [f"error read range={SAVE_ALL} count=3 resp=decerr beat=middle"], 0)]
    for index, (text, errors, unfilled) in enumerate(phases, start=1):
        lines += ["", f"# {text}", "counters mark"] + errors
        lines += [job.tree() for job in jobs]
        lines += ["wait", f"expect errors={2 if index == 1 else 3}", f"counters expect spills=moved unfilled={unfilled}"]
        lines += [job.accept("expect=OK") for job in jobs]
        lines += ["wait", "check"]
    return lines


def settings_backlogged(args):
    jobs = [Job(tenant, 340 + tenant, 256) for tenant in range(6)]
    lines = ["# QUANTUM, STINT and WEIGHT written while six tenants are backlogged on four contexts",
             "seed 101", "watchdog hang=1000000"]
    lines += setup(jobs)
    lines += reference_runs(jobs)
    lines += ["", "tally mark", "counters mark", "mem read=100..200 write=100..200 rstall=10"]
    lines += [job.tree("loop=2 expect=OK") for job in jobs]
    steps = [["quantum value=512"], ["stint value=0"], ["tenant 2 weight=4", "stint value=4000"],
             ["quantum value=1", "tenant 4 weight=255"], ["quantum value=65535", "stint value=65535"],
             ["quantum value=256", "stint value=1536", "tenant 2 weight=1", "tenant 4 weight=1"]]
    for step in steps:
        lines += ["wait cycles=15000"] + step
    lines += ["wait cycles=15000", "loop stop", "wait", "tally expect",
              "counters expect spills=moved fills=moved unfilled=0", "check"]
    return lines


def reset_takeover(args):
    busy = busy_jobs(args, 350)
    late = Job(4, 354, 64, nodes=16, grp=4)
    step = Job(0, 359, 40, nodes=8, grp=2, slot=1)
    lines = ["# Reset while a newcomer has taken over a context being spilled", "seed 102", "watchdog hang=1000000"]
    for trigger, where in (("write", SAVE_ALL), ("read", f"{hex40(late.q)}..{hex40(late.q + 256 * 64)}")):
        what = "the victim's spill writes" if trigger == "write" else "the newcomer's query reads"
        lines += [""]
        lines += setup(busy + [late])
        lines += [slow_memory()]
        lines += [job.tree() for job in busy]
        lines += [f"wait cycles={NEWCOMER_WAIT}", late.tree(), f"# Reset during {what}",
                  f"wait {trigger} range={where} timeout=400000", "reset cycles=3", "tally zero",
                  "mem read=1..4 write=1..4 rstall=0", "# A serving step on the same sequence numbers"]
        lines += step.data()
        lines += [f"SEQ_NEW ten=0 seq={busy[0].seq} expect=OK",
                  f"APPEND seq={busy[0].seq} tok=40 k={hex40(step.k)} v={hex40(step.v)} expect=OK",
                  f"FORK seq={busy[0].seq} new={step.seq} expect=OK", step.tree("expect=OK"),
                  f"ACCEPT seq={step.seq} path=0,2,5 expect=OK",
                  f"FREE seq={busy[0].seq} expect=OK", f"FREE seq={step.seq} expect=OK", "wait", "check"]
        lines += [f"SEQ_NEW ten={job.tenant} seq={job.seq} expect=OK" for job in busy[1:] + [late]]
        lines += ["wait"] + [f"FREE seq={job.seq} expect=OK" for job in busy[1:] + [late]] + ["wait"]
    return lines


POOL_ALL = "0x44_0000_0000..0x44_0200_0000"


def queued_takeover(args, first_seq, seed, variant):
    """Tenants 0 to 2 stream a page a visit and tenant 3 eight pages, so early in tenant 3's visit
    tenant 0 has the oldest last page and tenant 1 the next. Two newcomers rung then take over
    tenant 0's context and then tenant 1's, whose spill comes after tenant 0's."""
    oldest = Job(0, first_seq, 512)
    victim = Job(1, first_seq + 1, 1024)
    third = Job(2, first_seq + 2, 512)
    long_visits = Job(3, first_seq + 3, 1536)
    late = [Job(4, first_seq + 4, 64, nodes=16, grp=4), Job(5, first_seq + 5, 64, nodes=16, grp=4)]
    waves = [[Job(tenant, first_seq + tenant, 256) for tenant in range(first, first + 4)] for first in (6, 10)]
    titles = {"abort": "the second victim aborts on a failed draft-row write before its spill starts",
              "spill_error": "SLVERR on the statistics write of the second victim, whose spill comes after the first",
              "free": "FREE of the second victim's sequence before its spill starts"}
    lines = [f"# S-6: two takeovers in one spill, and {titles[variant]}", f"seed {seed}", "watchdog hang=1000000",
             f"tenant {long_visits.tenant} weight={FOLLOWER_PAGES}"]
    lines += setup([oldest, victim, third, long_visits] + late + waves[0] + waves[1])
    lines += ["", "tally mark", "counters mark", slow_memory()]

    # Start the victim alone
    if variant == "abort":
        lines += ["# Tenant 1's job runs alone, so the next pool write is its first draft row. Its response",
                  "# carries an error and is held until the job has been marked for the second newcomer",
                  f"error write range={POOL_ALL} count=1", f"hold write range={POOL_ALL}"]
    lines += [victim.tree("expect=OK" if variant == "free" else "expect=AXI_ERROR"),
              f"wait write range={POOL_ALL} timeout=100000"]
    lines += [job.tree("expect=OK") for job in (oldest, third, long_visits)]
    if variant == "spill_error":
        lines.append(f"error write range={victim.save_range()} count=1 resp=slverr")

    # Ring the newcomers
    lines += ["# Tenant 3's visit starts after this page of tenant 2",
              f"wait read seq={third.seq} block=6 timeout=400000",
              late[0].tree("expect=OK"), "wait cycles=100", late[1].tree("expect=OK"),
              "# The spill of tenant 0 has started, and tenant 1 waits for the next one",
              f"wait write range={oldest.save_range()} timeout=400000"]
    if variant != "spill_error":
        lines += ["# Let tenant 1 drain first. Tenant 0's spill takes about 5,000 cycles, so it still runs",
                  "wait cycles=1500"]
    if variant == "abort":
        lines.append("hold release")
    elif variant == "free":
        lines.append(f"FREE seq={victim.seq} expect=OK")

    # Check the first part
    errors = 0 if variant == "free" else 1
    spilled = "0,1" if variant == "free" else "0"
    lines += ["wait", f"expect errors={errors}", f"tally expect spilled={spilled}"]
    if variant == "abort":
        lines.append("# Tenant 1 ended before its spill started, so every spill has its fill")
    lines.append(f"counters expect spills=moved fills=moved unfilled={1 if variant == 'spill_error' else 0}")

    # Use every context twice
    for index, wave in enumerate(waves):
        lines += ["", "# Four new jobs at once need all four contexts, so a context never freed forces a spill"]
        if index == 0:
            lines.append("mem read=10..40 write=10..40")
        lines += ["tally mark", "counters mark"]
        lines += [job.tree("expect=OK") for job in wave]
        lines += ["wait", "tally expect", "counters expect spills=zero fills=zero"]
    lines.append("check")
    return lines


def takeover_victim_abort(args):
    return queued_takeover(args, 167, 103, "abort")


def takeover_queued_spill_error(args):
    return queued_takeover(args, 181, 104, "spill_error")


def takeover_victim_free(args):
    return queued_takeover(args, 366, 105, "free")


def fairness_settings(stint, quantum):
    return lambda args: fairness(args, stint=stint, quantum=quantum)


CASES = {
    "sched_fairness": fairness,
    "sched_start_latency": start_latency,
    "sched_start_cold_table": start_latency_cold_table,
    "sched_one_node_newcomer": one_node_newcomer,
    "sched_short_jobs": short_jobs,
    "sched_few_rows": few_rows,
    "sched_blocked_rings": blocked_rings,
    "spill_free_abort": spill_free_abort,
    "spill_axi_error": spill_axi_error,
    "spill_reset": spill_reset,
    "spill_last_page": spill_last_page,
    "review_takeover_empty_prefix": takeover_empty_prefix,
    "review_takeover_spill_error": takeover_spill_error_stats,
    "review_takeover_spill_error_rows": takeover_spill_error_rows,
    "review_takeover_malformed": takeover_malformed,
    "review_takeover_rows_up": takeover_rows_up,
    "review_takeover_rows_down": takeover_rows_down,
    "review_blocked_newcomers": blocked_newcomers,
    "sched_two_newcomers": two_newcomers,
    "sched_fill_newcomer": fill_newcomer,
    "sched_victim_ends": victim_ends,
    "spill_fill_abort_free": fill_abort_free,
    "spill_errors_stint": spill_errors_stint,
    "sched_settings_backlogged": settings_backlogged,
    "spill_reset_takeover": reset_takeover,
    "review_takeover_victim_abort": takeover_victim_abort,
    "review_takeover_queued_spill_error": takeover_queued_spill_error,
    "review_takeover_victim_free": takeover_victim_free,
}

# The same 16 tenants at each STINT and QUANTUM, a table of settings that only make perf runs
PERF_CASES = {}
for _stint in (0, STINT_DEFAULT):
    for _pages in (1, 2, 4, 8):
        if _stint == STINT_DEFAULT and _pages == 1:
            continue
        _name = f"sched_fairness_stint{_stint}_quantum{_pages}"
        PERF_CASES[_name] = fairness_settings(_stint, 256 * _pages)


def write_cases(cases, args, script, folder=None):
    out = folder or args.out
    out.mkdir(parents=True, exist_ok=True)
    for name, build in cases.items():
        lines = build(args)
        text = f"# Generated by dv/scripts/{script}.py\n{lines[0]}\n" + "\n".join(lines[1:]) + "\n"
        (out / f"{name}.cmd").write_text(text)
        print(f"{script}: wrote {name}.cmd ({len(lines)} lines)")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=pathlib.Path, default=pathlib.Path("dv/tests/cases"))
    parser.add_argument("--fair-prefix", type=int, default=256)
    parser.add_argument("--fair-warmup", type=int, default=100000)
    parser.add_argument("--fair-measure", type=int, default=400000)
    parser.add_argument("--busy-prefix", type=int, default=1536)
    parser.add_argument("--short-measure", type=int, default=300000)
    args = parser.parse_args()
    write_cases(CASES, args, "sched_cases")
    write_cases(PERF_CASES, args, "sched_cases", args.out / "perf")


if __name__ == "__main__":
    main()
