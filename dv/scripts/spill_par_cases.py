#!/usr/bin/env python3
"""Write the command files of parent arrays changed after setup and of failed fills (spill_par_*.cmd,
spill_fill_errors.cmd)."""

import argparse
import pathlib

from sched_cases import Job, SAVE_BASE, SAVE_STRIDE, hex40, jobs_setup, write_cases


def save_low(job):
    return SAVE_BASE + SAVE_STRIDE * job.tenant


def q_range(job):
    return f"{hex40(job.q)}..{hex40(job.q + 256 * job.nodes * job.grp)}"


def closing(lines, unfilled):
    lines += ["wait", "tally expect", f"counters expect spills=moved fills=moved unfilled={unfilled}", "check"]


def rewritten_spilled(args):
    """A parent array rewritten to another valid tree while its job is spilled."""
    jobs = [Job(t, 200 + t, 128, nodes=16, grp=4) for t in range(6)]
    lines = ["# Parent arrays rewritten to other valid trees while their jobs are spilled: the jobs keep"
             " the trees read at setup", "seed 91", "watchdog hang=1000000", "parent reads=once"]
    lines += jobs_setup(jobs)
    lines += ["wait", "", "tally mark", "counters mark", "mem read=60..120 write=60..120 rstall=5"]
    lines += [job.tree("expect=OK") for job in jobs]
    lines += ["", "# Tenant 0's job is spilled, and its tree becomes a chain",
              f"wait write range={jobs[0].save_range()} timeout=400000",
              f"parents addr={hex40(jobs[0].par)} nodes={jobs[0].nodes} shape=chain",
              "# Tenant 1's job is spilled, and its tree becomes a star",
              f"wait write range={jobs[1].save_range()} timeout=400000",
              f"parents addr={hex40(jobs[1].par)} nodes={jobs[1].nodes} shape=star"]
    lines += [job.accept("expect=OK") for job in jobs]
    closing(lines, 0)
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
    jobs = [Job(t, 220 + t, 160, nodes=16, grp=2) for t in range(6)]
    target = jobs[0]
    save = f"{hex40(save_low(target))}..{hex40(save_low(target) + 33 * 1024)}"
    rewrites = [("a chain", "nodes=16 shape=chain"), ("malformed, with a second root", "list=-1,0,-1"),
                ("a star", "nodes=16 shape=star")]
    lines = ["# Tenant 0's parent array rewritten at three of its job's spills, valid, malformed and valid"
             " again", "seed 93", "watchdog hang=1000000", "parent reads=once"]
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
    of a second spill, beside five tenants that go on. Five jobs are left after the failures, so
    the spills go on to the end."""
    jobs = [Job(t, 230 + t, 192, nodes=16, grp=2) for t in range(8)]
    saves = [f"{hex40(save_low(job))}..{hex40(save_low(job) + 33 * 1024)}" for job in jobs]
    lines = ["# Failed fill reads of the query rows and of the save area, and a failed spill write after"
             " a fill, beside tenants without errors", "seed 94", "watchdog hang=1000000"]
    lines += jobs_setup(jobs)
    lines += ["wait", "", "tally mark", "counters mark", "mem read=40..80 write=40..80 rstall=5"]
    lines += [jobs[0].tree("expect=AXI_ERROR"), jobs[1].tree("expect=AXI_ERROR"),
              jobs[2].tree("expect=AXI_ERROR")]
    lines += [job.tree("expect=OK") for job in jobs[3:]]
    lines += ["", "# Tenant 0's job is spilled, so its next query read is a fill's",
              f"wait write range={saves[0]} timeout=400000",
              f"error read range={q_range(jobs[0])} count=1 resp=decerr beat=middle",
              "", "# Tenant 1's second fill fails on its save area",
              f"wait read range={saves[1]} timeout=400000",
              f"wait write range={saves[1]} timeout=400000",
              f"error read range={saves[1]} count=1 resp=slverr",
              "", "# Tenant 2's job fails on a spill after its first fill, so it ends while spilled",
              f"wait read range={saves[2]} timeout=400000",
              f"error write range={saves[2]} count=1 resp=slverr"]
    lines += [job.accept("expect=OK") for job in jobs[3:]]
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
