#!/usr/bin/env python3
"""Clock-level replay of the sector buffer's schedule at the top zone."""

import argparse
import dataclasses
import sys

# Top-zone budgets in channel clocks
PERIOD = {"large": 4608, "small": 9216}
DET_PASS = {"large": 2470, "small": 2470 + 2304}
RUN_BASE = 290
RUN_ITER = 650
WRITEBACK = 148  # first write-back write to done
SLOTS = {"large": 4, "small": 3}
RESULTS = {"large": 12, "small": 6}
RECORD_WORDS = 1024
CHANNEL_MHZ = 450
ITER_LOCAL = 4
ITER_GLOBAL = 6
DET_QUIET = 3
RECORD_TAKE = 2  # first clock after a sector's end in which its record can be taken

# Testbench timing: gate period, beats, and the stand-ins' pass and run lengths
TB_BEATS = {"large": 64, "small": 128}
TB_GATE_EXTRA = 3
TB_RUN_FIXED = 8 + 16 + 1
TB_RECORD_CLOCKS = 20

POLICIES = ("oldest", "lend")
CASES = ("back_to_back", "hard", "exhaust")


@dataclasses.dataclass
class Sector:
    seq: int
    needs: int
    capture: int
    state: str = "wait"
    slot: int = -1
    gi: int = 0
    valid: bool = False
    ready: int = 0
    passes: list = dataclasses.field(default_factory=list)
    runs: list = dataclasses.field(default_factory=list)
    done: int = -1
    outcome: str = ""
    leave: int = -1


def run_finishes(end, cancel):
    """Whether a decoder run ending at clock end finishes despite a cancel in clock cancel.

    The decoder ignores a cancel from the clock of its first write-back write on.
    """
    return end - cancel <= WRITEBACK


class Replay:
    """One build, one policy and one list of sectors, replayed clock by clock.

    A sector n has its first beat at n * period and its last beat capture - 1
    clocks later. needs is the number of decoder runs after which it converges.
    """

    def __init__(self, build, policy, needs, host_mhz=CHANNEL_MHZ, det_pass=None, run=None,
                 period=None, capture=None, record_clocks=None):
        self.build = build
        self.policy = policy
        self.period = PERIOD[build] if period is None else period
        self.capture = self.period if capture is None else capture
        self.det_pass = DET_PASS[build] if det_pass is None else det_pass
        self.run = RUN_BASE + RUN_ITER * ITER_LOCAL if run is None else run
        self.record_clocks = -(-RECORD_WORDS * CHANNEL_MHZ // host_mhz)
        if record_clocks is not None:
            self.record_clocks = record_clocks
        self.slots = [None] * SLOTS[build]
        self.results = RESULTS[build]
        self.sectors = [Sector(n, k, n * self.period) for n, k in enumerate(needs)]
        self.entries = 0
        self.max_entries = 0
        self.det = None
        self.det_end = 0
        self.det_free = 0
        self.det_done_next = -1
        self.dec = None
        self.dec_end = 0
        self.dec_free = 0
        self.reclaims = 0
        self.dropped = 0
        self.out_next = 0
        self.out_busy = None
        self.out_end = 0

    # Grant order: oldest first, or first passes and runs ahead of later ones
    def key(self, sector):
        if self.policy == "lend":
            return (sector.gi != 0, sector.seq)
        return (sector.seq,)

    # With fewer than four slots, later passes wait while a first pass is pending, except in the
    # clock after a pass ended with done (not after a cancel)
    def holds_later(self, clock):
        if self.policy != "lend" or len(self.slots) >= 4 or clock == self.det_done_next:
            return False
        return any(s.state == "capture" or (s.state == "det" and s.gi == 0)
                   for s in self.sectors)

    # Clocks of the run that starts now, the same for every run here
    def run_clocks(self, sector):
        return self.run

    def ready(self, state, clock):
        return [s for s in self.sectors if s.state == state and s.ready <= clock]

    def finish(self, sector, clock, outcome):
        sector.done = clock
        sector.outcome = outcome
        sector.state = "gone" if outcome == "no data" else "done"
        if outcome == "no data":
            self.entries -= 1

    def step(self, clock):
        self.output(clock)
        self.complete(clock)
        first = self.allocate(clock)

        # Last beat, ready for the detector from the second clock after it
        for sector in self.sectors:
            if sector.state == "capture" and clock == sector.capture + self.capture - 1:
                sector.state = "det"
                sector.ready = clock + 2

        # Grants, none in the clock of a first beat
        if first is None and self.det is None and clock >= self.det_free:
            ready = self.ready("det", clock)
            if self.holds_later(clock):
                ready = [s for s in ready if s.gi == 0]
            if ready:
                sector = min(ready, key=self.key)
                sector.state = "on_det"
                sector.passes.append([clock + 1, None])
                self.det = sector
                self.det_end = clock + 1 + self.det_pass
        if first is None and self.dec is None and clock >= self.dec_free:
            ready = self.ready("dec", clock)
            if ready:
                sector = min(ready, key=self.key)
                sector.state = "on_dec"
                sector.runs.append([clock + 1, None])
                self.dec = sector
                self.dec_end = clock + 1 + self.run_clocks(sector)

    # Pass and run ends
    def complete(self, clock):
        if self.det is not None and clock == self.det_end:
            sector = self.det
            sector.passes[-1][1] = clock
            sector.state = "dec"
            sector.ready = clock + 1
            self.det = None
            self.det_free = clock + 1
            self.det_done_next = clock + 1
        if self.dec is not None and clock == self.dec_end:
            sector = self.dec
            sector.runs[-1][1] = clock
            sector.gi += 1
            sector.valid = True
            self.dec = None
            self.dec_free = clock + 1
            if sector.state == "orphan":
                self.finish(sector, clock, "partial")
            elif sector.gi >= sector.needs or sector.gi >= ITER_GLOBAL:
                self.slots[sector.slot] = None
                self.finish(sector, clock, "ok")
            else:
                sector.state = "det"
                sector.ready = clock + 1

    # First beat: a free slot, else the oldest iterating sector is ended
    def allocate(self, clock):
        first = None
        for sector in self.sectors:
            if sector.capture == clock:
                first = sector
        if first is None:
            return None
        free = [k for k, holder in enumerate(self.slots) if holder is None]
        victims = sorted((s for s in self.sectors
                          if s.state in ("det", "on_det", "dec", "on_dec")),
                         key=lambda s: s.seq)
        if self.entries >= self.results or not (free or victims):
            self.dropped += 1
            first.state = "gone"
            first.outcome = "no slot"
            first.done = clock
            return first
        if free:
            slot = free[0]
        else:
            slot = victims[0].slot
            self.reclaims += 1
            self.end_victim(victims[0], clock)
        first.slot = slot
        first.state = "capture"
        self.slots[slot] = first
        self.entries += 1
        self.max_entries = max(self.max_entries, self.entries)
        return first

    def end_victim(self, victim, clock):
        if victim.state == "on_det":
            victim.passes[-1][1] = clock + 1
            self.det = None
            self.det_free = clock + 1 + DET_QUIET
        if victim.state == "on_dec":
            # Cancel in the next clock, which ends a run not yet in its write-back a clock later
            victim.state = "orphan"
            if not run_finishes(self.dec_end, clock + 1):
                victim.runs[-1][1] = clock + 2
                self.dec = None
                self.dec_free = clock + 3
                self.finish(victim, clock + 2, "partial" if victim.valid else "no data")
            return
        self.finish(victim, clock, "partial" if victim.valid else "no data")

    # Output side: records in order, an entry freed when its record has streamed
    def output(self, clock):
        if self.out_busy is not None and clock == self.out_end:
            if self.out_busy.outcome in ("ok", "partial"):
                self.entries -= 1
            self.out_busy = None
        if self.out_busy is None and self.out_next < len(self.sectors):
            sector = self.sectors[self.out_next]
            if sector.state in ("done", "gone") and clock >= sector.done + RECORD_TAKE:
                sector.leave = clock
                self.out_busy = sector
                has_data = sector.outcome in ("ok", "partial")
                self.out_end = clock + (self.record_clocks if has_data else 1)
                self.out_next += 1

    def replay(self):
        clock = 0
        limit = (len(self.sectors) + 40) * self.period
        while clock < limit:
            self.step(clock)
            clock += 1
            if self.out_next == len(self.sectors) and self.out_busy is None:
                break
        return self

    def stalled(self):
        """Sectors whose first pass or first run waited for a unit."""
        late = []
        for s in self.sectors:
            if not s.passes:
                continue
            if s.passes[0][0] > s.capture + self.capture + 2:
                late.append(s.seq)
            elif s.runs and s.runs[0][0] > s.passes[0][1] + 2:
                late.append(s.seq)
        return late


class Listed(Replay):
    """Sectors with first beats of their own and runs as long as their local iterations.

    locals_ holds, for each sector, the local iterations of each decoder run; the
    sector converges after its last run.
    """

    def __init__(self, build, firsts, capture, locals_, host_mhz=CHANNEL_MHZ, det_pass=None,
                 run_base=RUN_BASE, run_iter=RUN_ITER):
        super().__init__(build, "lend", [len(runs) for runs in locals_], host_mhz,
                         det_pass=det_pass, capture=capture)
        for sector, first in zip(self.sectors, firsts):
            sector.capture = first
        self.lengths = [[run_base + run_iter * local for local in runs] for runs in locals_]

    def run_clocks(self, sector):
        return self.lengths[sector.seq][len(sector.runs) - 1]


def case_needs(case, count, hard_at, hard_iters=ITER_GLOBAL):
    if case == "back_to_back":
        return [1] * count
    if case == "hard":
        return [hard_iters if n == hard_at else 1 for n in range(count)]
    return [ITER_GLOBAL + 1] * count


def hard_limit(build, policy, count, hard_at, **timing):
    """Most global iterations the hard sector takes with every neighbour kept."""
    best = 0
    for iters in range(1, ITER_GLOBAL + 1):
        needs = [iters if n == hard_at else 1 for n in range(count)]
        replay = Replay(build, policy, needs, **timing).replay()
        if all(s.outcome == "ok" for s in replay.sectors) and replay.sectors[hard_at].gi == iters:
            best = iters
        else:
            break
    return best


def sweep(build, policy):
    """Fewest global iterations of the hard sector over passes and runs below the budgets."""
    fewest = ITER_GLOBAL
    for det_pass in range(DET_PASS[build] - 600, DET_PASS[build] + 1, 150):
        for local in range(1, ITER_LOCAL + 1):
            run = RUN_BASE + RUN_ITER * local
            for hard_at in range(4):
                limit = hard_limit(build, policy, hard_at + 14, hard_at, det_pass=det_pass,
                                   run=run)
                print(f"schedule: {build} {policy} pass {det_pass} run {run} hard sector "
                      f"{hard_at}: {limit}")
                fewest = min(fewest, limit)
    return fewest


def testbench_timing(build):
    """The buffer testbench's gate period and its stand-ins' lengths at the scaled budgets."""
    gate = TB_BEATS[build] + TB_GATE_EXTRA
    det_len = gate * DET_PASS[build] // PERIOD[build]
    dec_len = gate * (RUN_BASE + RUN_ITER * ITER_LOCAL) // PERIOD[build] - TB_RUN_FIXED
    return {"period": gate, "capture": TB_BEATS[build], "det_pass": det_len + 2,
            "run": dec_len + TB_RUN_FIXED + 1, "record_clocks": TB_RECORD_CLOCKS}


def span(item):
    return f"{item[0]}-{item[1]}"


def report(replay, case, verbose):
    period = replay.period
    worst = max(s.leave - s.capture for s in replay.sectors)
    hard = [s for s in replay.sectors if s.needs > 1]
    fewest = min((s.gi for s in hard), default=1)
    ended = [s.seq for s in replay.sectors if s.outcome != "ok"]
    no_data = [s.seq for s in replay.sectors if s.outcome == "no data"]
    print(f"schedule: {replay.build} build, {case}, policy {replay.policy}: "
          f"worst latency {worst} clocks ({worst / period:.2f} T), "
          f"reclaims {replay.reclaims}, no slot {replay.dropped}, "
          f"entries in use {replay.max_entries}, fewest global iterations {fewest}, "
          f"waits {len(replay.stalled())}, ended early {len(ended)}, no data {len(no_data)}")
    if verbose:
        for s in replay.sectors:
            print(f"  seq {s.seq:2d} first beat {s.capture:6d} "
                  f"passes {' '.join(span(p) for p in s.passes):44s} "
                  f"runs {' '.join(span(r) for r in s.runs):44s} "
                  f"end {s.done:6d} {s.outcome:8s} leaves {s.leave:6d} "
                  f"latency {s.leave - s.capture:6d}")
    return {"fewest": fewest, "ended": ended, "no_data": no_data, "stalled": replay.stalled(),
            "reclaims": replay.reclaims, "dropped": replay.dropped,
            "entries": replay.max_entries}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", choices=("large", "small", "both"), default="both")
    parser.add_argument("--policy", choices=POLICIES + ("both",), default="both")
    parser.add_argument("--case", choices=CASES + ("all",), default="all")
    parser.add_argument("--sectors", type=int, default=16)
    parser.add_argument("--hard-at", type=int, default=2)
    parser.add_argument("--hard-iters", type=int, default=ITER_GLOBAL)
    parser.add_argument("--host-mhz", type=int, default=CHANNEL_MHZ)
    parser.add_argument("--verbose", action="store_true")
    parser.add_argument("--sweep", action="store_true",
                        help="replay the hard sector with passes and runs below the budgets")
    parser.add_argument("--testbench", action="store_true",
                        help="replay the hard sector at the buffer testbench's timing")
    args = parser.parse_args()

    builds = ("large", "small") if args.build == "both" else (args.build,)
    policies = POLICIES if args.policy == "both" else (args.policy,)
    cases = CASES if args.case == "all" else (args.case,)

    if args.sweep:
        for build in builds:
            for policy in policies:
                fewest = sweep(build, policy)
                print(f"schedule: {build} build, policy {policy}, shorter passes and runs: "
                      f"the hard sector takes at least {fewest} global iterations with every "
                      f"neighbour kept")
        return 0

    if args.testbench:
        for build in builds:
            for policy in policies:
                timing = testbench_timing(build)
                limit = hard_limit(build, policy, 16, args.hard_at, **timing)
                print(f"schedule: {build} build testbench timing {timing}, policy {policy}: "
                      f"the hard sector takes {limit} global iterations with every neighbour kept")
        return 0

    failures = []
    for build in builds:
        for policy in policies:
            for case in cases:
                needs = case_needs(case, args.sectors, args.hard_at, args.hard_iters)
                replay = Replay(build, policy, needs, args.host_mhz).replay()
                result = report(replay, case, args.verbose)
                if case == "back_to_back" and (result["stalled"] or result["ended"]):
                    failures.append(f"{build} {policy}: back-to-back sectors wait or end early")
                if case == "hard" and build == "large" and args.hard_iters == ITER_GLOBAL and (
                        result["fewest"] < ITER_GLOBAL or result["ended"]
                        or result["entries"] > RESULTS[build]):
                    failures.append(f"{build} {policy}: the hard sector does not take "
                                    f"{ITER_GLOBAL} global iterations with every neighbour kept")
                if case == "exhaust" and result["no_data"]:
                    failures.append(f"{build} {policy}: a sector left with no data")
            limit = hard_limit(build, policy, args.sectors, args.hard_at)
            print(f"schedule: {build} build, policy {policy}: the hard sector takes "
                  f"{limit} global iterations with every neighbour kept")
            lost = []
            for iters in range(1, ITER_GLOBAL + 1):
                needs = case_needs("hard", args.sectors, args.hard_at, iters)
                replay = Replay(build, policy, needs, args.host_mhz).replay()
                lost.append(sum(1 for s in replay.sectors if s.outcome == "no slot"))
            print(f"schedule: {build} build, policy {policy}: neighbours without a slot for a "
                  f"hard sector of 1 to {ITER_GLOBAL} global iterations: "
                  f"{', '.join(map(str, lost))}")
    for failure in failures:
        print("schedule: FAIL", failure)
    print(f"schedule: {len(failures)} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
