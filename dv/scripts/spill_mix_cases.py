#!/usr/bin/env python3
"""Write the command files of spill and fill meeting other traffic (spill_mix_*.cmd)."""

import argparse
import pathlib
import random

from sched_cases import FOLLOWER_PAGES, Job, far_note, hex40, jobs_setup, long_followers, window, write_cases


def operands(tenant, slot):
    """Data area of a tenant's extra sequences, below the job operands of sched_cases."""
    return window(tenant) + 0x0800_0000 + 0x0010_0000 * slot


def rows(address, count):
    return f"data addr={hex40(address)} rows={count}"


def accounting(lines):
    """End of a phase: every counter, every page and every charge."""
    lines += ["wait", "tally expect", "counters expect unfilled=0", "check"]


def sequence_commands(args):
    """Commands on the spilled tenants' own sequences while their jobs spill and fill."""
    tenants = range(6)
    jobs = [Job(t, 300 + t, 72, nodes=16, grp=2) for t in tenants]
    lines = ["# FORK, APPEND, SEQ_NEW, FREE and ACCEPT on the sequences of tenants whose jobs spill",
             "seed 81", "watchdog hang=1000000"]
    lines += jobs_setup(jobs)
    for job in jobs:
        extra = operands(job.tenant, 0)
        for offset, count in ((0, 20), (0x1_4000, 33), (0x3_0000, 3), (0x4_0000, 2)):
            lines += [rows(extra + offset, count), rows(extra + 0x8_0000 + offset, count)]
        lines.append(f"FORK seq={job.seq} new={job.seq + 20} expect=OK")
    lines += ["wait", "", "# Every job shares its partial last page with a sibling",
              "tally mark", "counters mark", "mem read=40..80 write=40..80 rstall=5"]
    for job in jobs:
        lines.append(job.tree("expect=OK"))
    for job in jobs:
        extra = operands(job.tenant, 0)
        k, v = extra, extra + 0x8_0000
        sibling, other, child = job.seq + 20, job.seq + 40, job.seq + 60
        lines += [f"# Tenant {job.tenant}: its sibling writes the shared page, a new sequence forks",
                  f"APPEND seq={sibling} tok=20 k={hex40(k)} v={hex40(v)} expect=OK",
                  f"SEQ_NEW ten={job.tenant} seq={other} expect=OK",
                  f"APPEND seq={other} tok=33 k={hex40(k + 0x1_4000)} v={hex40(v + 0x1_4000)} expect=OK",
                  f"FORK seq={other} new={child} expect=OK"]
    lines += ["", "# Once a context has been spilled, free and write beside the spilled jobs",
              "wait write range=0x40_0200_0000..0x40_0206_0000 timeout=400000"]
    for job in jobs:
        extra = operands(job.tenant, 0)
        k, v = extra, extra + 0x8_0000
        sibling, other, child = job.seq + 20, job.seq + 40, job.seq + 60
        lines += [f"FREE seq={sibling} expect=OK",
                  f"APPEND seq={child} tok=3 k={hex40(k + 0x3_0000)} v={hex40(v + 0x3_0000)} expect=OK",
                  f"ACCEPT seq={job.seq} path=0,1,3,8 expect=OK",
                  f"FORK seq={job.seq} new={job.seq + 80} expect=OK",
                  f"APPEND seq={job.seq + 80} tok=2 k={hex40(k + 0x4_0000)} v={hex40(v + 0x4_0000)} expect=OK",
                  f"FREE seq={other} expect=OK"]
    accounting(lines)

    # A second round: each tenant's next job on the forked sequence, the parent freed meanwhile
    lines += ["", "# Jobs on the forked sequences while their parents are freed", "tally mark", "counters mark"]
    for job in jobs:
        second = Job(job.tenant, job.seq + 80, 0, nodes=16, grp=2, slot=1)
        lines += second.data()[-4:]
        lines.append(second.tree("expect=OK"))
    lines.append("wait write range=0x40_0200_0000..0x40_0206_0000 timeout=400000")
    for job in jobs:
        lines.append(f"FREE seq={job.seq} expect=OK")
    for job in jobs:
        lines.append(f"ACCEPT seq={job.seq + 80} path=2 expect=OK")
    accounting(lines)
    return lines


def random_arrivals(args, seed=82):
    """Tenants at weights 1 to 4 arriving at random with short and long jobs."""
    rng = random.Random(seed)
    tenants = list(range(10))
    lines = ["# Ten tenants at weights 1 to 4 with short and long jobs arriving at random",
             f"seed {seed}", "watchdog hang=1000000"]
    lines += [f"tenant {t} weight={rng.randint(1, 4)}" for t in tenants]
    plans = []
    for tenant in tenants:
        prefix = rng.choice([0, 7, 33, 100, 150, 190, 250])
        shapes = []
        for _ in range(rng.randint(1, 3)):
            if rng.random() < 0.3:
                nodes, grp = rng.randint(1, 6), rng.randint(1, 3)
            else:
                nodes = rng.randint(12, 32)
                grp = rng.randint(1, 64 // nodes)
            shapes.append((nodes, grp))
        plans.append((tenant, prefix, shapes))

    # Operands of every job of a tenant, one slot each
    events = []
    for tenant, prefix, shapes in plans:
        seq = 380 + tenant
        for index, (nodes, grp) in enumerate(shapes):
            job = Job(tenant, seq, prefix, nodes=nodes, grp=grp, slot=index)
            if index == 0:
                lines += job.data()
                lines += job.create()
            else:
                lines += job.data()[-4:]
            events.append((rng.randint(0, 15000), job, index))
    lines += ["wait", "", "tally mark", "counters mark", "mem read=20..120 write=20..120 rstall=5"]

    # Arrivals in time order, each job followed by an ACCEPT that waits for it
    events.sort(key=lambda event: event[0])
    now = 0
    for start, job, index in events:
        if start > now:
            lines.append(f"wait cycles={start - now}")
            now = start
        path = ",".join(str(n) for n in sorted(rng.sample(range(job.nodes), min(job.nodes, 2))))
        lines += [f"# Tenant {job.tenant} job {index}: {job.nodes} nodes of {job.grp} heads",
                  job.tree("expect=OK"), f"ACCEPT seq={job.seq} path={path} expect=OK"]
    lines += ["wait", "tally expect", "counters expect spills=moved fills=moved unfilled=0", "check"]
    return lines


def blocked_rings(args):
    """A halted ring and a full completion ring with TREEs queued do not cause spills."""
    busy = [Job(t, 400 + t, 160, nodes=32, grp=2) for t in range(4)]
    halted = Job(4, 404, 48, nodes=8, grp=2)
    full = Job(5, 405, 48, nodes=8, grp=2)
    lines = ["# A halted ring and a full completion ring beside four streaming jobs, then both resume",
             "seed 83", "watchdog hang=1000000", "tenant 5 cq=4"]
    lines += jobs_setup(busy + [halted, full])
    lines += ["wait", "", "tally mark", "counters mark", "mem read=40..80 write=40..80 rstall=5",
              "# Tenant 5 leaves its three completions unread, so its TREE cannot be dispatched",
              "cq hold ten=5"]
    extra = operands(5, 0)
    lines += [rows(extra, 4), rows(extra + 0x8_0000, 4)]
    lines += [f"APPEND seq=405 tok=1 k={hex40(extra + 256 * n)} v={hex40(extra + 0x8_0000 + 256 * n)} expect=OK"
              for n in range(3)]
    lines += ["wait cycles=3000", full.tree("expect=OK"),
              "# Tenant 4's TREE descriptor read fails, so its ring halts with the TREE unread",
              "error read range=0x40_0110_0000..0x40_0110_1000 count=1 beat=middle",
              halted.tree("expect=OK"), "wait cycles=2000", "expect pending=1 ten=4",
              "expect pending=1 ten=5"]
    lines += far_note(400, 41, 124, 8.60)
    lines += [job.tree("expect=OK") for job in busy]
    lines += ["wait ten=0", "wait ten=1", "wait ten=2", "wait ten=3",
              "expect pending=1 ten=4", "expect pending=1 ten=5",
              "# Neither blocked ring may take a context from the four jobs",
              "counters expect spills=zero fills=zero",
              "reg read RING_STATUS ten=4 mask=3 expect=3"]
    lines += [job.accept("expect=OK") for job in busy]
    lines += ["wait ten=0", "wait ten=1", "wait ten=2", "wait ten=3", "",
              "# Both rings resume while the four tenants run again, so six jobs share four contexts",
              "counters mark"]
    lines += [job.tree("expect=OK") for job in busy]
    lines += ["wait cycles=4000", "reg write RING_CTRL ten=4 value=3", "cq release ten=5",
              "wait ten=4", "wait ten=5", halted.accept("expect=OK"), full.accept("expect=OK")]
    lines += [job.accept("expect=OK") for job in busy]
    lines += ["wait", "counters expect spills=moved fills=moved unfilled=0"]
    lines += ["tally expect", "reg read FAULT_COUNT expect=1", "check"]
    return lines


def errors_beside(args):
    """Failed spill writes and fill reads beside other tenants' table walks and copies. Tenants 2 and
    3 stream eight pages a visit and the others one, so tenant 1 is spilled during tenant 2's visit
    and tenant 2 during tenant 3's, each while its job has pages left, and tenant 2 is filled again."""
    jobs = [Job(t, 420 + t, 100, nodes=16, grp=3) for t in range(6)]
    jobs[2] = Job(2, 422, 16 * FOLLOWER_PAGES * 3, nodes=16, grp=1)
    jobs[3] = Job(3, 423, 16 * FOLLOWER_PAGES * 5, nodes=16, grp=1)
    failed = jobs[1:3]
    lines = ["# A failed accumulator write of a spill and a failed accumulator read of a fill, beside"
             " FORK, APPEND and FREE of tenants 6 and 7 and a failed MSI write",
             "seed 84", "watchdog hang=1000000",
             "# Tenants 2 and 3 stream eight pages a visit, so tenant 1 is spilled during tenant 2's visit"
             " and tenant 2 during tenant 3's"]
    lines += long_followers(jobs[2:4])
    lines += jobs_setup(jobs)
    for tenant in (6, 7):
        extra = operands(tenant, 0)
        lines += [rows(extra, 300), rows(extra + 0x8_0000, 300),
                  f"SEQ_NEW ten={tenant} seq={440 + tenant}",
                  f"APPEND seq={440 + tenant} tok=300 k={hex40(extra)} v={hex40(extra + 0x8_0000)}"]
    lines += ["wait", "", "tally mark", "counters mark", "mem read=40..100 write=40..100 rstall=5"]

    # Tenant 1 fails on a spill's accumulator burst, tenant 2 on a fill's accumulator read
    save1 = 0x40_0201_0000
    save2 = 0x40_0202_0000
    lines += [f"error write range={hex40(save1)}..{hex40(save1 + 0x8000)} count=1 resp=slverr",
              f"error read range={hex40(save2)}..{hex40(save2 + 0x8000)} count=1 resp=decerr beat=middle",
              "# Tenant 3's MSI write fails once: a fault of no command",
              "error write range=0x40_0000_00c0..0x40_0000_00c4 count=1"]
    lines += [job.tree("expect=AXI_ERROR" if job in failed else "expect=OK") for job in jobs]
    for round_index in range(3):
        for tenant in (6, 7):
            seq = 440 + tenant
            child = 450 + tenant + 2 * round_index
            extra = operands(tenant, 0) + 0x4_0000 + 0x1000 * round_index
            lines += [rows(extra, 8), rows(extra + 0x10_0000, 8),
                      f"FORK seq={seq} new={child} expect=OK",
                      f"APPEND seq={child} tok=8 k={hex40(extra)} v={hex40(extra + 0x10_0000)} expect=OK",
                      f"FREE seq={child} expect=OK"]
        lines.append("wait cycles=3000")
    lines += ["wait", "expect errors=3"]
    lines += [job.accept() if job in failed else job.accept("expect=OK") for job in jobs]
    lines += ["wait", "tally expect spilled=1,2", "counters expect spills=moved fills=moved unfilled=1",
              "reg read FAULT_COUNT expect=1", "check"]
    return lines


def reset_counters(args):
    """Reset during a fill beside a table walk, then counters and a serving step."""
    jobs = [Job(t, 460 + t, 64, nodes=16, grp=2) for t in range(6)]
    walker = 8
    lines = ["# Reset with a fill outstanding and a FORK walk running, counters read after it",
             "seed 85", "watchdog hang=1000000"]
    lines += jobs_setup(jobs)
    extra = operands(walker, 0)
    walker_append = f"APPEND seq=470 tok=600 k={hex40(extra)} v={hex40(extra + 0x10_0000)}"
    lines += [rows(extra, 600), rows(extra + 0x10_0000, 600), f"SEQ_NEW ten={walker} seq=470",
              walker_append, "wait", "",
              "tally mark", "counters mark", "mem read=60..120 write=60..120 rstall=5"]
    lines += [job.tree() for job in jobs]
    lines += ["wait read range=0x40_0200_0000..0x40_0206_0000 timeout=400000",
              "FORK seq=470 new=471", "wait cycles=300", "reset cycles=3", "tally zero",
              "reg read FAULT_COUNT expect=0", "reg read USED ten=0 expect=0",
              "mem read=5..20 write=5..20 rstall=0", "",
              "# The same sequence numbers and operands again, after the reset"]
    lines += jobs_setup(jobs)
    lines += [f"SEQ_NEW ten={walker} seq=470 expect=OK", walker_append + " expect=OK", "wait", "tally mark",
              "counters mark",
              "mem read=40..80 write=40..80 rstall=5"]
    lines += [job.tree("expect=OK") for job in jobs]
    lines += [f"FORK seq=470 new=471 expect=OK"]
    lines += [job.accept("expect=OK") for job in jobs]
    accounting(lines)
    return lines


def halted_jobs(args):
    """Rings halted, held and reweighted while their own jobs are spilled."""
    jobs = [Job(t, 480 + t, 90, nodes=13, grp=3) for t in range(6)]
    lines = ["# A ring halted and a completion ring held while the tenant's job is spilled, and weights"
             " changed meanwhile", "seed 86", "watchdog hang=1000000", "tenant 1 cq=2"]
    lines += [f"tenant {job.tenant} weight={1 + job.tenant % 4}" for job in jobs]
    lines += jobs_setup(jobs)
    lines += ["wait", "", "tally mark", "counters mark", "mem read=40..80 write=40..80 rstall=5"]
    lines += [job.tree("expect=OK") for job in jobs]
    lines += ["# Tenant 1 stops reading completions, tenant 2's next descriptor read fails",
              "cq hold ten=1", "wait fetched ten=2",
              "error read range=0x40_0108_0000..0x40_0108_1000 count=1",
              "wait write range=0x40_0201_0000..0x40_0203_0000 timeout=400000"]
    lines += [jobs[2].accept("expect=OK"), jobs[1].accept("expect=OK"),
              "tenant 0 weight=4", "tenant 3 weight=1", "tenant 5 weight=3",
              "wait ten=0", "wait ten=3", "wait ten=4", "wait ten=5",
              "# Both jobs end although their rings are stopped",
              "wait cycles=10000", "expect pending=1 ten=2", "expect pending=1 ten=1",
              "reg read RING_STATUS ten=2 mask=3 expect=3",
              "tally expect", "reg write RING_CTRL ten=2 value=3", "cq release ten=1"]
    accounting(lines)
    return lines


def small_quantum(args):
    """A quantum of 16 array cycles, so that a tenant needs many visits for one page."""
    jobs = [Job(t, 490 + t, 40, nodes=8, grp=2) for t in range(6)]
    lines = ["# Six tenants on four contexts at a quantum of 16, a sixteenth of a page per weight unit",
             "seed 87", "quantum value=16"]
    lines += [f"tenant {job.tenant} weight={1 + job.tenant % 4}" for job in jobs]
    lines += jobs_setup(jobs)
    lines += ["wait", "", "tally mark", "counters mark", "mem read=20..60 write=20..60 rstall=5"]
    lines += [job.tree("expect=OK") for job in jobs]
    lines += [job.accept("expect=OK") for job in jobs]
    accounting(lines)
    return lines


def save_moved(args):
    """SAVE_BASE moved between jobs, high byte included: the next spills use the new areas."""
    jobs = [Job(t, 500 + t, 112, nodes=16, grp=2) for t in range(6)]
    lines = ["# Spills before and after SAVE_BASE of every tenant moves to 0x43_0000_0000 and up",
             "seed 88", "watchdog hang=1000000"]
    lines += jobs_setup(jobs)
    lines += ["wait", "", "tally mark", "counters mark", "mem read=30..60 write=30..60 rstall=5"]
    lines += [job.tree("expect=OK") for job in jobs]
    lines += [job.accept("expect=OK") for job in jobs]
    lines += ["wait", "counters expect spills=moved fills=moved unfilled=0", "",
              "# Move every save area while no job is live"]
    lines += [f"tenant {job.tenant} save={hex40(0x43_0000_0000 + 0x1_0000 * job.tenant)}" for job in jobs]
    lines += [f"reg read SAVE_BASE_HI ten={job.tenant} expect=0x43" for job in jobs[:2]]
    lines += ["counters mark"]
    lines += [job.tree("expect=OK") for job in jobs]
    lines += ["wait write range=0x43_0000_0000..0x43_0006_0000 timeout=400000"]
    lines += [job.accept("expect=OK") for job in jobs]
    lines += ["wait", "counters expect spills=moved fills=moved unfilled=0", "tally expect", "check"]
    return lines


def draft_failure(args):
    """A draft-row write that fails while its job is being spilled. Tenant 0 streams a page a visit
    and tenant 1 after it eight, so tenant 0 is spilled for the fifth tenant's job or at the latest
    during tenant 1's visit, and the write's response is held until that spill has begun. Tenant 0 streams alone until the others have set
    up, so its job is longer than theirs."""
    target = Job(0, 506, 160, nodes=16, grp=2)
    follower = Job(1, 507, 16 * FOLLOWER_PAGES * 4, nodes=16, grp=1)
    others = [Job(t, 506 + t, 96, nodes=16, grp=2) for t in (2, 3, 4)]
    jobs = [target, follower] + others
    pool = "0x44_0000_0000..0x44_0200_0000"
    save = target.save_range()
    lines = ["# A failed draft-row write whose response is held until the job's spill has begun, so that"
             " the job fails while it is spilled and is not filled again", "seed 89", "watchdog hang=1000000"]
    lines += long_followers([follower])
    lines += jobs_setup(jobs)
    lines += ["wait", "", "tally mark", "counters mark", "mem read=30..60 write=30..60 rstall=5",
              "# Tenant 0's job is alone, so the next pool write is its first draft row",
              f"error write range={pool} count=1", f"hold write range={pool}",
              target.tree("expect=AXI_ERROR"), f"wait write range={pool} timeout=100000"]
    lines += [job.tree("expect=OK") for job in jobs[1:]]
    lines += ["# The statistics burst opens the spill, and the accumulator rows take at least 512 more cycles",
              f"wait write range={save} timeout=400000", "hold release", "wait ten=0"]
    lines += [job.accept("expect=OK") for job in jobs]
    lines += ["wait", "expect errors=1", f"tally expect spilled={target.tenant}",
              "counters expect spills=moved unfilled=1", "check"]
    return lines


def shapes(args):
    """Extreme shapes that spill: empty prefixes, one node of 64 heads, 63 rows."""
    shapes_list = [(0, 64, 1), (0, 1, 64), (17, 33, 1), (5, 3, 21), (64, 21, 3), (100, 64, 1)]
    jobs = [Job(t, 440 + t, prefix, nodes=nodes, grp=grp) for t, (prefix, nodes, grp) in enumerate(shapes_list)]
    fillers = [Job(t, 440 + t, 240, nodes=16, grp=4) for t in (6, 7)]
    lines = ["# Six jobs of unusual shapes beside two long ones on four contexts: empty prefixes, one node"
             " of 64 heads and 63 query rows", "seed 90", "watchdog hang=1000000"]
    lines += jobs_setup(fillers + jobs)
    lines += ["wait", "", "tally mark", "counters mark", "mem read=30..60 write=30..60 rstall=5"]
    lines += [job.tree("expect=OK") for job in fillers + jobs]
    lines += [f"ACCEPT seq={job.seq} path=0 expect=OK" for job in fillers + jobs]
    lines += ["wait", "tally expect", "counters expect spills=moved fills=moved unfilled=0", "check"]
    return lines


def save_unaligned(args):
    """Save areas aligned to 256 bytes but not to 4 KiB, so that 4 KiB boundaries cut the spills."""
    shapes_list = [(16, 4, 0xF00), (21, 3, 0xE00), (1, 1, 0xF00), (13, 3, 0x100), (5, 1, 0x800), (32, 2, 0x300)]
    prefix = 16 * (2 * FOLLOWER_PAGES + 1)
    jobs = [Job(t, 140 + t, prefix, nodes=nodes, grp=grp) for t, (nodes, grp, _) in enumerate(shapes_list)]
    follower = Job(6, 146, 16 * FOLLOWER_PAGES * 5, nodes=16, grp=1)
    lines = ["# Six jobs of 64, 63, 1, 39, 5 and 64 query rows whose save areas start 256 to 3,840 bytes"
             " past a 4 KiB boundary", "seed 97", "watchdog hang=1000000"]
    lines += [f"tenant {t} save={hex40(0x40_0300_0000 + 0x1_0000 * t + offset)}"
              for t, (_, _, offset) in enumerate(shapes_list)]
    lines += ["# Every visit streams eight pages, and each job has a whole visit and more left after its"
              " jump, so it is spilled during the next tenant's visit"]
    lines += long_followers(jobs + [follower])
    lines += jobs_setup(jobs + [follower])
    lines += ["wait", "", "tally mark", "counters mark", "mem read=30..60 write=30..60 rstall=5",
              "# Tenant 6 streams first, so that no job of the six streams alone meanwhile",
              follower.tree("expect=OK"), f"wait read seq={follower.seq} block=0 timeout=100000"]
    lines += [job.tree("expect=OK") for job in jobs]
    lines += [f"ACCEPT seq={job.seq} path=0 expect=OK" for job in jobs + [follower]]
    lines += ["wait", "tally expect spilled=0,1,2,3,4,5", "counters expect spills=moved fills=moved unfilled=0",
              "check"]
    return lines


def ended_spilled(args):
    """Two jobs that end while spilled and one whose fill fails, for SPILL_COUNT and FILL_COUNT."""
    targets = [Job(t, 150 + t, 112, nodes=16, grp=2) for t in (0, 2, 4)]
    followers = [Job(t, 150 + t, 16 * FOLLOWER_PAGES * visits, nodes=16, grp=1)
                 for t, visits in ((1, 3), (3, 4), (5, 5))]
    others = [Job(t, 150 + t, 112, nodes=16, grp=2) for t in (6, 7)]
    jobs = sorted(targets + followers + others, key=lambda job: job.tenant)
    save = {job.tenant: 0x40_0200_0000 + 0x1_0000 * job.tenant for job in targets}
    lines = ["# Failed spill writes end two jobs while spilled and a failed fill read ends a third, beside"
             " five tenants that go on", "seed 96", "watchdog hang=1000000",
             "# Tenants 0, 2 and 4 stream a page a visit and each is followed by a long visit, so each is"
             " spilled every round"]
    lines += long_followers(followers)
    lines += jobs_setup(jobs)
    lines += ["wait", "", "tally mark", "counters mark", "mem read=30..60 write=30..60 rstall=5",
              "# Tenant 0's first spill fails on its statistics burst",
              f"error write range={hex40(save[0] + 0x8000)}..{hex40(save[0] + 0x8400)} count=1 resp=slverr"]
    lines += [job.tree("expect=AXI_ERROR" if job in targets else "expect=OK") for job in jobs]
    lines += ["", "# Tenant 2's spill after a fill fails on an accumulator burst",
              f"wait read range={hex40(save[2])}..{hex40(save[2] + 0x8400)} timeout=400000",
              f"error write range={hex40(save[2])}..{hex40(save[2] + 0x8000)} count=1 resp=decerr",
              "", "# Tenant 4's next fill fails on its query rows",
              f"wait write range={hex40(save[4])}..{hex40(save[4] + 0x8400)} timeout=400000",
              f"error read range={hex40(targets[2].q)}..{hex40(targets[2].q + 256 * 32)} count=1 resp=slverr"]
    lines += [f"ACCEPT seq={job.seq} path=0 expect=OK" for job in jobs if job not in targets]
    lines += ["wait", "expect errors=3", "tally expect", "counters expect spills=moved fills=moved unfilled=2",
              "check"]
    return lines


def free_errors(args):
    """FREE of spilled jobs' sequences, then a failed fill of one and a failed spill of the other."""
    jobs = [Job(t, 160 + t, 160, nodes=16, grp=2) for t in range(7)]
    save = [0x40_0200_0000 + 0x1_0000 * job.tenant for job in jobs]
    lines = ["# FREE of two spilled jobs' sequences, then the fill of one and a spill write of the other"
             " fail, beside five tenants that go on", "seed 98", "watchdog hang=1000000"]
    lines += jobs_setup(jobs)
    lines += ["wait", "", "tally mark", "counters mark", "mem read=30..60 write=30..60 rstall=5"]
    lines += [job.tree("expect=AXI_ERROR" if job.tenant < 2 else "expect=OK") for job in jobs]
    lines += ["", "# Tenant 0's job is spilled: FREE makes its sequence DRAINING, and its fill fails",
              f"wait write range={hex40(save[0])}..{hex40(save[0] + 0x8400)} timeout=400000",
              f"FREE seq={jobs[0].seq} expect=OK",
              f"error read range={hex40(save[0])}..{hex40(save[0] + 0x8400)} count=1 resp=decerr",
              "", "# Tenant 1's job is spilling: one of its accumulator writes fails, and FREE follows",
              f"wait write range={hex40(save[1] + 0x8000)}..{hex40(save[1] + 0x8400)} timeout=400000",
              f"error write range={hex40(save[1])}..{hex40(save[1] + 0x8000)} count=1 resp=slverr",
              f"FREE seq={jobs[1].seq} expect=OK"]
    lines += [f"ACCEPT seq={job.seq} path=0 expect=OK" for job in jobs[2:]]
    lines += ["wait", "expect errors=2", "reg read USED ten=0 expect=0", "reg read USED ten=1 expect=0",
              "tally expect", "counters expect spills=moved fills=moved unfilled=1", "check"]
    return lines


CASES = {
    "spill_mix_sequences": sequence_commands,
    "spill_mix_arrivals": random_arrivals,
    "spill_mix_blocked": blocked_rings,
    "spill_mix_errors": errors_beside,
    "spill_mix_reset": reset_counters,
    "spill_mix_halted": halted_jobs,
    "spill_mix_quantum": small_quantum,
    "spill_mix_save_moved": save_moved,
    "spill_mix_draft_failure": draft_failure,
    "spill_mix_shapes": shapes,
    "spill_mix_save_unaligned": save_unaligned,
    "spill_mix_ended": ended_spilled,
    "spill_mix_free_errors": free_errors,
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=pathlib.Path, default=pathlib.Path("dv/tests/cases"))
    parser.add_argument("--arrival-seeds", type=int, nargs="*", default=[],
                        help="write only spill_mix_arrivals at these seeds, for make soak")
    args = parser.parse_args()
    if args.arrival_seeds:
        cases = {f"spill_mix_arrivals_s{seed}": (lambda a, s=seed: random_arrivals(a, s))
                 for seed in args.arrival_seeds}
        write_cases(cases, args, "spill_mix_cases")
    else:
        write_cases(CASES, args, "spill_mix_cases")


if __name__ == "__main__":
    main()
