#!/usr/bin/env python3
"""Write the command files of parent arrays changed after setup and of failed fills (spill_par_*.cmd,
spill_fill_errors.cmd)."""

import argparse
import pathlib

from sched_cases import FOLLOWER_PAGES, Job, SAVE_BASE, SAVE_STRIDE, hex40, jobs_setup, long_followers, write_cases


def save_low(job):
    return SAVE_BASE + SAVE_STRIDE * job.tenant


def q_range(job):
    return f"{hex40(job.q)}..{hex40(job.q + 256 * job.nodes * job.grp)}"


def closing(lines, unfilled, spilled=()):
    tally = "tally expect" + (" spilled=" + ",".join(str(job.tenant) for job in spilled) if spilled else "")
    lines += ["wait", tally, f"counters expect spills=moved fills=moved unfilled={unfilled}", "check"]


def rewritten_spilled(args):
    """A parent array rewritten to another valid tree while its job is spilled."""
    targets = [Job(t, 200 + t, 128, nodes=16, grp=4) for t in (0, 2)]
    followers = [Job(t, 200 + t, 16 * FOLLOWER_PAGES * visits, nodes=16, grp=4) for t, visits in ((1, 4), (3, 5))]
    others = [Job(t, 200 + t, 128, nodes=16, grp=4) for t in (4, 5)]
    jobs = sorted(targets + followers + others, key=lambda job: job.tenant)
    lines = ["# Parent arrays rewritten to other valid trees while their jobs are spilled: the jobs keep"
             " the trees read at setup", "seed 91", "watchdog hang=1000000", "parent reads=once",
             "# Tenants 0 and 2 stream a page a visit and tenants 1 and 3 after them eight, so tenants 0"
             " and 2 are spilled every round"]
    lines += long_followers(followers)
    lines += jobs_setup(jobs)
    lines += ["wait", "", "tally mark", "counters mark", "mem read=60..120 write=60..120 rstall=5"]
    lines += [job.tree("expect=OK") for job in jobs]
    lines += ["", "# Tenant 0's job is spilled, and its tree becomes a chain",
              f"wait write range={targets[0].save_range()} timeout=400000",
              f"parents addr={hex40(targets[0].par)} nodes={targets[0].nodes} shape=chain",
              "# Tenant 2's job is spilled, and its tree becomes a star",
              f"wait write range={targets[1].save_range()} timeout=400000",
              f"parents addr={hex40(targets[1].par)} nodes={targets[1].nodes} shape=star"]
    lines += [job.accept("expect=OK") for job in jobs]
    closing(lines, 0, targets)
    return lines


def malformed_resident(args):
    """Parent arrays made malformed after setup while the jobs are resident, before any spill."""
    first = [Job(t, 210 + t, 256, nodes=16, grp=4) for t in range(4)]
    later = [Job(t, 210 + t, 128, nodes=16, grp=4) for t in (4, 5)]
    broken = ["-1,-1", "5", "-1,0,2", "-1,0,1,-7"]
    lines = ["# Parent arrays made malformed after setup while four jobs hold the four contexts, then two"
             " more tenants make them spill", "seed 92", "watchdog hang=1000000", "parent reads=once"]
    lines += jobs_setup(first + later)
    lines += ["wait", "", "tally mark", "counters mark", "mem read=60..120 write=60..120 rstall=5"]
    lines += [job.tree("expect=OK") for job in first]
    lines += ["# Let every job pass its setup, with no spill yet", "wait cycles=6000",
              "counters expect spills=zero fills=zero",
              "# A second root, a root that is not node 0, a parent at its own node, a negative parent"]
    lines += [f"parents addr={hex40(job.par)} list={text}" for job, text in zip(first, broken)]
    lines += ["", "# Two more tenants take contexts from the four jobs"]
    lines += [job.tree("expect=OK") for job in later]
    lines += [job.accept("expect=OK") for job in first + later]
    closing(lines, 0)
    return lines


def several_visits(args):
    """One tenant's parent array rewritten at each of three spills of its job."""
    target = Job(0, 220, 112, nodes=16, grp=2)
    follower = Job(1, 221, 16 * FOLLOWER_PAGES * 5, nodes=16, grp=1)
    others = [Job(t, 220 + t, 80, nodes=16, grp=2) for t in range(2, 6)]
    jobs = [target, follower] + others
    save = f"{hex40(save_low(target))}..{hex40(save_low(target) + 33 * 1024)}"
    rewrites = [("a chain", "nodes=16 shape=chain"), ("malformed, with a second root", "list=-1,0,-1"),
                ("a star", "nodes=16 shape=star")]
    lines = ["# Tenant 0's parent array rewritten at three of its job's spills, valid, malformed and valid"
             " again", "seed 93", "watchdog hang=1000000", "parent reads=once",
             "# Tenant 0 streams a page a visit and tenant 1 after it eight, so tenant 0 is spilled every round"]
    lines += long_followers([follower])
    lines += jobs_setup(jobs)
    lines += ["wait", "", "tally mark", "counters mark", "mem read=40..80 write=40..80 rstall=5"]
    lines += [job.tree("expect=OK") for job in jobs]
    for index, (what, form) in enumerate(rewrites):
        if index:
            lines += [f"wait read range={save} timeout=400000"]
        lines += [f"# Spill {index + 1} of tenant 0's job: its tree becomes {what}",
                  f"wait write range={save} timeout=400000",
                  f"parents addr={hex40(target.par)} {form}"]
    lines += [job.accept("expect=OK") for job in jobs]
    closing(lines, 0)
    return lines


def fill_errors(args):
    """A failed query read of a fill, a failed save-area read of a second fill and a failed write
    of a third spill, beside five tenants that go on. Tenants 0, 2 and 4 stream a page a visit and
    each is followed by a long visit, so each is spilled every round, and five jobs are left after
    the failures, so that the spills go on to the end."""
    targets = [Job(t, 230 + t, 112, nodes=16, grp=2) for t in (0, 2, 4)]
    followers = [Job(t, 230 + t, 16 * FOLLOWER_PAGES * visits, nodes=16, grp=1)
                 for t, visits in ((1, 3), (3, 4), (5, 5))]
    others = [Job(t, 230 + t, 112, nodes=16, grp=2) for t in (6, 7)]
    jobs = sorted(targets + followers + others, key=lambda job: job.tenant)
    saves = {job.tenant: f"{hex40(save_low(job))}..{hex40(save_low(job) + 33 * 1024)}" for job in targets}
    lines = ["# Failed fill reads of the query rows and of the save area, and a failed spill write after"
             " a fill, beside tenants without errors", "seed 94", "watchdog hang=1000000"]
    lines += long_followers(followers)
    lines += jobs_setup(jobs)
    lines += ["wait", "", "tally mark", "counters mark", "mem read=40..80 write=40..80 rstall=5"]
    lines += [job.tree("expect=AXI_ERROR" if job in targets else "expect=OK") for job in jobs]
    lines += ["", "# Tenant 0's job is spilled, so its next query read is a fill's",
              f"wait write range={saves[0]} timeout=400000",
              f"error read range={q_range(targets[0])} count=1 resp=decerr beat=middle",
              "", "# Tenant 2's second fill fails on its save area",
              f"wait read range={saves[2]} timeout=400000",
              f"wait write range={saves[2]} timeout=400000",
              f"error read range={saves[2]} count=1 resp=slverr",
              "", "# Tenant 4's job fails on a spill after a fill, so it ends while spilled",
              f"wait read range={saves[4]} timeout=400000",
              f"error write range={saves[4]} count=1 resp=slverr"]
    lines += [job.accept("expect=OK") for job in jobs if job not in targets]
    lines += ["wait", "expect errors=3"]
    closing(lines, 1)
    return lines


CASES = {
    "spill_par_rewritten": rewritten_spilled,
    "spill_par_resident": malformed_resident,
    "spill_par_visits": several_visits,
    "spill_fill_errors": fill_errors,
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=pathlib.Path, default=pathlib.Path("dv/tests/cases"))
    args = parser.parse_args()
    write_cases(CASES, args, "spill_par_cases")


if __name__ == "__main__":
    main()
