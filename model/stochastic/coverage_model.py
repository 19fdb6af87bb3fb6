#!/usr/bin/env python3
# ============================================================================
# coverage_model.py : core-snippet pair coverage against window length
# ============================================================================

import argparse
import bisect
import math
import sys

import numpy as np

# ============================================================================
# Defaults
# ============================================================================

HORIZON        = 3_000_000
IDLE_MEAN      = 8000.0
IDLE_FRACTION  = 0.3
IMAGE_CYCLES   = 530
OPEN_CYCLES    = 256
STEP           = 32
TARGET         = 0.99
SWEEP          = "2000,4000,6000,8000,10000,12000,15000,20000,30000,40000,50000,60000"


# ============================================================================
# Analytic model
# ============================================================================

# One core that needs the window's snippet, in steps of STEP cycles. Run stage j
# means j steps of the run have passed without a job request.
class WindowChain:

    def __init__(self, durations, idle_mean, busy_mean, length):
        self.stages   = np.maximum(1, np.rint(durations / STEP).astype(int))
        self.keep     = math.exp(-STEP / idle_mean)
        wake          = 1.0 - math.exp(-STEP / busy_mean)
        count         = len(self.stages)
        width         = int(self.stages.max())
        rows          = np.arange(count)
        valid         = np.arange(width)[None, :] < self.stages[:, None]
        steps         = int(math.ceil(length / STEP)) + 1

        # Two starts: idle and claimed at the rotation, or busy
        run    = np.zeros((2, count, width))
        run[0, :, 0] = 1.0
        busy   = np.zeros((2, count))
        busy[1] = 1.0
        passed = np.zeros((2, count))
        self.run_history  = np.empty((steps, 2, count, width), dtype=np.float32)
        self.pass_history = np.empty((steps, 2, count))

        for step in range(steps):
            self.run_history[step]  = run
            self.pass_history[step] = passed
            survive  = run * self.keep
            aborted  = run.sum(axis=2) - survive.sum(axis=2)
            passed   = passed + survive[:, rows, self.stages - 1]
            started  = busy * wake
            busy     = busy - started + aborted
            run      = np.zeros_like(run)
            run[:, :, 1:] = survive[:, :, :-1]
            run     *= valid
            run[:, :, 0] += started

    def combine(self, history, open_steps, held, idle):
        # A core still running the last snippet at the rotation starts this one
        # when that run ends, or at its next idle gap if a job request aborts it.
        span    = min(len(held), open_steps)
        recent  = np.asarray(history[open_steps - span:open_steps + 1][::-1], dtype=float)
        claimed = recent[:, 0]
        busy    = recent[:, 1]
        decay   = self.keep ** np.arange(span + 1)
        shape   = (-1,) + (1,) * (claimed.ndim - 1)
        later   = np.cumsum(decay[:-1].reshape(shape) * busy[1:], axis=0)
        weight  = held[:span].reshape(shape)
        value   = (idle - held.sum()) * claimed[0] + (1.0 - idle) * busy[0]
        freed   = decay[1:].reshape(shape) * claimed[1:] + (1.0 - self.keep) * later
        return value + (weight * freed).sum(axis=0)

    def close(self, snippet, open_steps, extra_steps, held, idle):
        stages    = self.stages[snippet]
        running   = self.combine(self.run_history[:, :, snippet, :stages], open_steps, held, idle)
        passed    = self.combine(self.pass_history[:, :, snippet], open_steps, held, idle)
        remaining = stages - np.arange(stages)
        finish    = self.keep ** remaining * (remaining <= extra_steps)
        return float(passed + (running * finish).sum()), running

    def tail(self, snippet, running, needing):
        stages = self.stages[snippet]
        age    = np.arange(stages)
        alive  = self.keep ** age * np.cumsum(running)[stages - 1 - age]
        return STEP * float((1.0 - (1.0 - np.clip(alive, 0.0, 1.0)) ** needing).sum())


# Windows follow the rotation with their expected lengths. A pair still missing
# always sees its own snippet's window, so its snippet keeps its own time offset.
# A core that missed a window is busy at its close, and relaxes towards the idle
# fraction until the snippet's next window opens.
def predict(chain, window, horizon, args):
    count   = len(chain.stages)
    missing = np.ones(count)
    offset  = np.zeros(count)
    closed  = np.full(count, -math.inf)
    relax   = 1.0 / args.idle_mean + 1.0 / args.busy_mean
    time    = args.opening_cycles + args.image_cycles
    tail    = 0.0
    held    = np.zeros(1)

    while True:
        active = False
        for snippet in range(count):
            start  = time + offset[snippet]
            exists = 1.0 - (1.0 - missing[snippet]) ** args.cores
            if exists < 1e-12 or start >= horizon:
                continue
            active        = True
            length        = max(window, args.image_cycles + tail)
            open_steps    = int(round(length / STEP))
            left_steps    = (horizon - start) / STEP
            if left_steps < open_steps:
                open_steps = int(left_steps)
            settled       = 1.0 - math.exp(-(start - closed[snippet]) * relax)
            idle          = args.idle_fraction * settled
            scaled        = held * idle / args.idle_fraction
            gain, running = chain.close(snippet, open_steps, left_steps - open_steps, scaled, idle)
            needing       = args.cores * missing[snippet] / exists
            missing[snippet] *= 1.0 - gain

            # Skipped windows take no time and leave the buffers as they were
            stages = chain.stages[snippet]
            held   = np.pad(held, (0, max(0, stages - len(held))))[:stages] * (1.0 - exists) \
                + running[::-1] * exists * needing / args.cores
            tail   = exists * chain.tail(snippet, running, needing) + (1.0 - exists) * tail
            time  += exists * length
            offset[snippet] += (1.0 - exists) * length
            closed[snippet]  = start + length
        if not active:
            break

    return 1.0 - float(missing.mean())


def predict_target_time(chain, window, args, limit):
    low, high = 0, limit
    if predict(chain, window, high, args) < TARGET:
        return math.inf
    while high - low > 1000:
        middle = (low + high) // 2
        if predict(chain, window, middle, args) >= TARGET:
            high = middle
        else:
            low = middle
    return high


# ============================================================================
# Monte Carlo model
# ============================================================================

# Time to empty a job queue that holds the given number of jobs, with Poisson
# arrivals and exponential jobs. A busy period starts with one job.
def queue_busy(rng, jobs, idle_mean, busy_mean):
    job_mean = idle_mean * busy_mean / (idle_mean + busy_mean)
    waiting  = np.array(jobs, dtype=np.int64)
    busy     = np.zeros(waiting.shape)
    while True:
        serving = waiting > 0
        if not serving.any():
            return busy
        service           = rng.exponential(job_mean, int(serving.sum()))
        busy[serving]    += service
        waiting[serving] += rng.poisson(service / idle_mean) - 1


# Idle and busy periods per core. A queued core starts with the stationary
# queue length, geometric given that it is busy. An empty start has every
# queue empty when the job load is set, lead cycles before the epoch opens.
def idle_gaps(rng, cores, idle_mean, busy_mean, idle_fraction, limit, periods,
              begin="stationary", lead_cycles=0.0):
    pairs = int(2 * limit / (idle_mean + busy_mean)) + 64
    idle  = rng.exponential(idle_mean, (cores, pairs))
    queue = periods == "queue"
    if queue:
        busy = queue_busy(rng, np.ones((cores, pairs)), idle_mean, busy_mean)
    else:
        busy = rng.exponential(busy_mean, (cores, pairs))
    start = rng.random(cores) >= idle_fraction
    if queue:
        jobs = rng.geometric(idle_fraction, cores)
        lead = np.where(start, queue_busy(rng, jobs, idle_mean, busy_mean), 0.0)
    else:
        lead = np.where(start, rng.exponential(busy_mean, cores), 0.0)
    if begin == "empty":
        lead = np.full(cores, -lead_cycles)
    starts = lead[:, None] + np.cumsum(idle + busy, axis=1) - (idle + busy)
    ends   = starts + idle
    if (starts[:, -1] < 1.5 * limit).any():
        raise RuntimeError("idle gap trace shorter than the simulated time")
    return starts.tolist(), ends.tolist()


# Pass time of every pair in one epoch
def simulate(durations, window, args, seed, limit):
    rng          = np.random.default_rng(seed)
    starts, ends = idle_gaps(rng, args.cores, args.idle_mean, args.busy_mean,
                             args.idle_fraction, limit, args.busy_periods,
                             args.start, args.lead)
    count        = len(durations)
    passed       = np.full((args.cores, count), math.inf)
    free         = [0.0] * args.cores
    aborts       = 0
    pointer      = 0

    # Next needed snippet in rotation order
    def pick(stream):
        nonlocal pointer
        for offset in range(count):
            snippet = (pointer + offset) % count
            needing = np.flatnonzero(passed[:, snippet] > stream)
            if needing.size:
                pointer = snippet + 1
                return snippet, needing
        return None, None

    stream           = args.opening_cycles
    snippet, needing = pick(stream)
    rotation         = stream + args.image_cycles
    retiring_end     = rotation

    while snippet is not None and rotation < limit:

        # Window timing
        stream        = max(rotation, retiring_end)
        next_rotation = max(rotation + window, stream + args.image_cycles)
        duration      = durations[snippet]
        bound_end     = rotation

        # Runs of this window. The pick read the pass map before the runs of
        # the last window ended, but the cluster drops the need bit of a core
        # whose pass it has given, so that core does not run the snippet again.
        for core in needing:
            if math.isfinite(passed[core, snippet]):
                continue
            core_starts, core_ends = starts[core], ends[core]
            time = max(rotation, free[core])
            while True:
                gap   = bisect.bisect_right(core_ends, time)
                claim = max(time, core_starts[gap])
                if claim >= next_rotation:
                    break
                if core_ends[gap] - claim >= duration:
                    done = claim + duration
                    passed[core, snippet] = min(passed[core, snippet], done)
                    free[core] = done
                    bound_end  = max(bound_end, done)
                    break
                time       = core_ends[gap]
                aborts    += 1
                free[core] = time
                bound_end  = max(bound_end, time)

        retiring_end     = bound_end
        rotation         = next_rotation
        snippet, needing = pick(stream)

    return passed, aborts


def summarise(passed, aborts, horizon):
    cores  = passed.shape[0]
    times  = np.sort(passed.ravel())
    index  = int(math.ceil(TARGET * times.size)) - 1
    finish = min(times[-1], 3 * horizon) if math.isfinite(times[-1]) else 3 * horizon
    return float((times <= horizon).mean()), float(times[index]), aborts * 1e6 / cores / finish


# ============================================================================
# Reports
# ============================================================================

def parse_lengths(text):
    if ":" in text:
        low, high, count = text.split(":")
        return np.linspace(float(low), float(high), int(count))
    return np.array([float(value) for value in text.split(",")])


def cycles(value):
    return "   never" if math.isinf(value) else f"{value / 1e6:8.3f}"


def evaluate(chain, durations, window, args):
    analytic      = predict(chain, window, args.horizon, args)
    analytic_time = predict_target_time(chain, window, args, 3 * args.horizon)
    runs = [summarise(*simulate(durations, window, args, args.seed + run, 3 * args.horizon),
                      args.horizon) for run in range(args.runs)]
    return (analytic, analytic_time) + tuple(np.array(column) for column in zip(*runs))


# Cycle at which every pair has passed, one per run, infinite past the limit
def completion(durations, window, args):
    limit = 3 * args.horizon
    times = [simulate(durations, window, args, args.seed + run, limit)[0].max()
             for run in range(args.runs)]
    return np.array(times)


def report_completion(durations, window, args):
    times  = completion(durations, window, args)
    levels = (50, 90, 99, 99.9)
    values = np.quantile(times, [level / 100 for level in levels], method="higher")
    late   = int(np.isinf(times).sum())
    print(f"window {window:.0f} cycles, time until every pair has passed, Mcycles")
    print(f"  {'mean':>8}  " + "  ".join(f"{f'p{level:g}':>8}" for level in levels)
          + f"  {'max':>8}  {'runs past ' + cycles(3 * args.horizon).strip():>14}")
    print(f"  {cycles(times.mean())}  " + "  ".join(cycles(value) for value in values)
          + f"  {cycles(times.max())}  {late:14d}")


def main():
    parser = argparse.ArgumentParser(description="Pair coverage against window length")
    parser.add_argument("--window", type=float, default=20000)
    parser.add_argument("--cores", type=int, default=64)
    parser.add_argument("--lengths", default="2000:6000:16",
                        help="standalone snippet lengths, a comma list or low:high:count")
    parser.add_argument("--stretch", type=float, default=1.1)
    parser.add_argument("--overhead", type=float, default=150)
    parser.add_argument("--horizon", type=float, default=HORIZON)
    parser.add_argument("--idle-mean", type=float, default=IDLE_MEAN)
    parser.add_argument("--idle-fraction", type=float, default=IDLE_FRACTION)
    parser.add_argument("--image-cycles", type=float, default=IMAGE_CYCLES)
    parser.add_argument("--opening-cycles", type=float, default=OPEN_CYCLES)
    parser.add_argument("--busy-periods", choices=("queue", "exponential"), default="queue",
                        help="busy periods of a core that queues its jobs, or exponential")
    parser.add_argument("--start", choices=("stationary", "empty"), default="stationary",
                        help="job queues in their stationary state at the epoch open, "
                             "or empty when the load is set")
    parser.add_argument("--lead", type=float, default=0,
                        help="cycles from setting the job load to the epoch open, empty start")
    parser.add_argument("--complete", action="store_true",
                        help="report the time until every pair has passed over the runs")
    parser.add_argument("--runs", type=int, default=20)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sweep", nargs="?", const=SWEEP, default=None,
                        help="window lengths to tabulate, a comma list")
    args = parser.parse_args()
    args.busy_mean = args.idle_mean * (1.0 - args.idle_fraction) / args.idle_fraction

    lengths   = parse_lengths(args.lengths)
    durations = args.overhead + lengths * args.stretch
    windows   = [float(value) for value in args.sweep.split(",")] if args.sweep else [args.window]

    if args.complete:
        print(f"cores {args.cores}, snippets {len(lengths)}, "
              f"lengths {args.lengths}, s {args.stretch}, O {args.overhead:.0f}, "
              f"idle mean {args.idle_mean:.0f}, idle fraction {args.idle_fraction}, "
              f"{args.start} start, lead {args.lead:.0f}, {args.runs} runs from seed {args.seed}")
        for window in windows:
            report_completion(durations, window, args)
        return 0

    longest   = max(max(windows), args.image_cycles + durations.max()) + STEP
    chain     = WindowChain(durations, args.idle_mean, args.busy_mean, longest)

    print(f"cores {args.cores}, snippets {len(lengths)}, "
          f"L {lengths.min():.0f} to {lengths.max():.0f}, s {args.stretch}, "
          f"O {args.overhead:.0f}, idle mean {args.idle_mean:.0f}, "
          f"idle fraction {args.idle_fraction}, T {args.horizon:.0f}, "
          f"{args.runs} runs from seed {args.seed}")
    print(f"busy periods: {args.busy_periods} in the simulated runs, "
          f"exponential in the analytic chain")
    print()
    print(f"  {'window':>6}   {'passed by T':<41}  "
          f"{'99% passed, Mcycles':<19}   {'aborts per':>12}")
    print(f"  {'cycles':>6}   {'analytic':>8}  {'simulated':>9}  {'min .. max':<20}  "
          f"{'analytic':>8}  {'simulated':>9}   {'core, Mcycle':>12}")
    rows = []
    for window in windows:
        result = evaluate(chain, durations, window, args)
        analytic, analytic_time, fractions, times, aborts = result
        rows.append((-fractions.mean(), float(np.median(times)), window, analytic))
        print(f"  {window:6.0f}   {analytic:8.6f}  {fractions.mean():9.6f}  "
              f"{fractions.min():.6f} .. {fractions.max():.6f}  "
              f"{cycles(analytic_time)}  {cycles(rows[-1][1]):>9}   {aborts.mean():12.1f}")

    # Equal fractions are common near full coverage, so the faster window wins
    if len(windows) > 1:
        fraction, time, window, analytic = min(rows)
        print()
        print(f"best window {window:.0f} cycles: fraction at T simulated {-fraction:.6f}, "
              f"analytic {analytic:.6f}, 99% after {time / 1e6:.3f} Mcycles")
    return 0


if __name__ == "__main__":
    sys.exit(main())
