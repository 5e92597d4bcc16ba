#!/usr/bin/env python3
"""Plan and summary of the transient-recovery campaign."""

import argparse
import collections
import random
import statistics
import sys

GROUPS = ["array", "accumulator", "residue", "sequencer"]

# Outcomes of a run. Recovered means an alarm, a retry and a correct result.
OUTCOMES = ["no_effect", "recovered", "fault", "wrong_release", "hang", "disagree", "unclassified"]


def read_targets(path):
    targets = {group: [] for group in GROUPS}
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            index, group, width, name = line.split()
            targets[group].append((int(index), int(width), name))
    return targets


def read_golden(path):
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if fields and fields[0] == "job":
                return int(fields[1]), int(fields[2])
    sys.exit(f"campaign: no job line in {path}")


def plan(args):
    targets = read_targets(args.targets)
    jobs = [read_golden(path) for path in args.golden]
    only = read_numbers(args.only) if args.only else None
    rng = random.Random(args.seed)
    entries = [[] for _ in jobs]
    flip = 0
    for group in GROUPS:
        bits = sum(width for _, width, _ in targets[group])
        if bits == 0:
            sys.exit(f"campaign: group {group} has no state bits")
        for count in range(args.per_group):
            job = count % len(jobs)
            start, end = jobs[job]
            # Uniform over the bits of the group and over the cycles of the job
            pick = rng.randrange(bits)
            for index, width, name in targets[group]:
                if pick < width:
                    break
                pick -= width
            cycle = rng.randrange(start + 1, end)
            entries[job].append([cycle, flip, index, pick, group, name, 0])
            flip += 1

    # The confirmed share is drawn apart, so that the flips stay those of any
    # earlier plan with the same seed
    chosen = random.Random(args.seed + 1).sample(range(flip), round(flip * args.confirm / 100.0))
    for job_entries in entries:
        for entry in job_entries:
            entry[6] = 1 if entry[1] in chosen else 0

    kept = 0
    for job, path in enumerate(args.plans):
        with open(path, "w") as handle:
            handle.write(f"# flip number, state entry, bit, cycle, group, register, confirm; job {job}\n")
            for cycle, number, index, position, group, name, confirm in sorted(entries[job]):
                if only is not None and number not in only:
                    continue
                handle.write(f"flip {number} {index} {position} {cycle} {group} {name} {confirm}\n")
                kept += 1
    subset = f", {kept} of them in this run" if only is not None else ""
    print(f"campaign plan: {flip} flips, {args.per_group} per group, over {len(jobs)} jobs, "
          f"{len(chosen)} carried to the end after converging{subset}")


def read_numbers(path):
    with open(path) as handle:
        return {int(word) for word in handle.read().split()}


def read_plans(paths):
    flips = {}
    for job, path in enumerate(paths):
        with open(path) as handle:
            for line in handle:
                fields = line.split()
                if not fields or fields[0] != "flip":
                    continue
                number = int(fields[1])
                flips[number] = {
                    "job": job,
                    "position": int(fields[3]),
                    "cycle": int(fields[4]),
                    "group": fields[5],
                    "name": fields[6],
                    "confirm": fields[7] == "1",
                }
    return flips


def read_results(paths):
    results = {}
    exits = {}
    problems = []
    for path in paths:
        try:
            handle = open(path)
        except OSError:
            problems.append(f"results file missing: {path}")
            continue
        with handle:
            for line in handle:
                fields = line.split()
                if not fields:
                    continue
                if fields[0] == "exit" and len(fields) == 3:
                    exits[int(fields[1])] = fields[2]
                elif fields[0] == "result" and len(fields) >= 3:
                    number = int(fields[1])
                    values = dict(item.split("=", 1) for item in fields[3:] if "=" in item)
                    values["outcome"] = fields[2]
                    if number in results:
                        problems.append(f"flip {number} has two results")
                    results[number] = values
                else:
                    problems.append(f"unparsed line in {path}: {line.strip()}")
    return results, exits, problems


def summary(args):
    flips = read_plans(args.plans)
    results, exits, problems = read_results(args.results)
    if args.only:
        only = read_numbers(args.only)
        flips = {number: flip for number, flip in flips.items() if number in only}
        results = {number: result for number, result in results.items() if number in only}
    failed = list(problems)
    limit = args.retry_limit

    table = {group: collections.Counter() for group in GROUPS}
    costs = []
    not_recovered = []
    confirmed = 0
    converged = 0
    diverged = []
    cpu = []
    for number in sorted(flips):
        flip = flips[number]
        result = results.get(number)
        if result is None:
            outcome = "unclassified"
            result = {"outcome": outcome, "last_alarm": "-", "status": "-"}
            failed.append(f"flip {number} has no result (exit {exits.get(number, 'unknown')})")
        elif exits.get(number) != "0":
            failed.append(f"flip {number} ended with exit {exits.get(number, 'unknown')}")
        outcome = result["outcome"]
        if outcome not in OUTCOMES:
            failed.append(f"flip {number}: unknown outcome {outcome}")
            outcome = "unclassified"
        table[flip["group"]][outcome] += 1
        if "cpu" in result:
            cpu.append((float(result["cpu"]), number))
        alarms = int(result.get("alarms", "0"))
        table[flip["group"]]["hit"] += 1
        if alarms:
            table[flip["group"]]["alarmed"] += 1
        if int(result.get("converged_at", "-1")) >= 0:
            converged += 1
            if result.get("status", "-") != "-":
                confirmed += 1
            if int(result.get("diverged_at", "-1")) >= 0:
                diverged.append(number)
        retries = int(result.get("retries", "0"))
        if outcome == "recovered" and retries > 0 and int(result.get("converged_at", "-1")) >= 0:
            costs.append(int(result["shift"]) / retries)
        if outcome not in ("no_effect", "recovered"):
            not_recovered.append((number, flip, result, outcome))

    bits = {}
    if args.targets:
        bits = {group: sum(width for _, width, _ in entries) for group, entries in read_targets(args.targets).items()}
    print("Recovery campaign")
    print(f"  jobs: {len(args.plans)}, flips planned: {len(flips)}, results: {len(results)}")
    print()
    header = ["group", "bits", "flips", "no effect", "recovered", "fault", "wrong", "hang", "other", "alarmed"]
    print("  " + " ".join(f"{word:>11}" for word in header))
    totals = collections.Counter()
    for group in GROUPS:
        counts = table[group]
        totals.update(counts)
        other = counts["disagree"] + counts["unclassified"]
        row = [group, bits.get(group, "-"), counts["hit"], counts["no_effect"], counts["recovered"], counts["fault"],
               counts["wrong_release"], counts["hang"], other, counts["alarmed"]]
        print("  " + " ".join(f"{str(value):>11}" for value in row))
    other = totals["disagree"] + totals["unclassified"]
    row = ["all", sum(bits.values()) if bits else "-", totals["hit"], totals["no_effect"], totals["recovered"], totals["fault"],
           totals["wrong_release"], totals["hang"], other, totals["alarmed"]]
    print("  " + " ".join(f"{str(value):>11}" for value in row))
    print()

    hit = totals["hit"]
    good = totals["no_effect"] + totals["recovered"]
    alarmed = totals["alarmed"]
    alarmed_good = sum(1 for number in flips if number in results
                       and int(results[number].get("alarms", "0")) > 0
                       and results[number]["outcome"] in ("no_effect", "recovered"))
    rate_all = 100.0 * good / hit if hit else 0.0
    rate_alarmed = 100.0 * alarmed_good / alarmed if alarmed else 100.0
    print(f"  finished correctly: {good} of {hit} hit jobs ({rate_all:.1f}%)")
    target = f", target {args.target:.0f}%" if args.target else ", no target in this run"
    print(f"  finished correctly after an alarm: {alarmed_good} of {alarmed} ({rate_alarmed:.1f}%){target}")
    print(f"  converged early: {converged}, carried to the end after converging: {confirmed}"
          f" ({len(diverged)} left the fault-free commits)")
    if costs:
        costs.sort()
        over = sum(1 for cost in costs if limit and cost > limit)
        bound = f"; limit {limit} cycles, {over} runs over it" if limit else ""
        print(f"  retry cost per retry: median {statistics.median(costs):.0f}, max {costs[-1]:.0f} cycles"
              f" over {len(costs)} recovered runs{bound}")
    if cpu:
        longest, number = max(cpu)
        print(f"  processor time of the forked runs: {sum(time for time, _ in cpu):.0f} s in all,"
              f" longest {longest:.0f} s (flip {number})")
    print()
    print("  Runs that did not recover:")
    if not not_recovered:
        print("    none")
    for number, flip, result, outcome in not_recovered:
        print(f"    flip {number}: job {flip['job']} {flip['group']} {flip['name']} bit {flip['position']}"
              f" cycle {flip['cycle']}: {outcome}, status {result.get('status', '-')},"
              f" last alarm {result.get('last_alarm', '-')}")
    print()

    if totals["wrong_release"]:
        failed.append(f"{totals['wrong_release']} runs released a wrong output")
    if totals["hang"]:
        failed.append(f"{totals['hang']} runs hung")
    if totals["disagree"]:
        failed.append(f"{totals['disagree']} converged runs did not end correctly or left the fault-free commits")
    if totals["unclassified"]:
        failed.append(f"{totals['unclassified']} runs could not be classified")
    if args.min_confirm and converged and confirmed * 100 < args.min_confirm * converged:
        failed.append(f"only {confirmed} of {converged} converged runs were carried to the end")
    if args.target and rate_alarmed < args.target:
        failed.append(f"recovery after an alarm {rate_alarmed:.1f}% is below {args.target:.0f}%")
    if args.cost_check and limit and costs and costs[-1] > limit:
        failed.append(f"a retry cost {costs[-1]:.0f} cycles, over the limit of {limit}")
    for line in failed:
        print(f"FAIL: {line}")
    print(f"{args.name}: {'FAILED' if failed else 'passed'}")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw = sub.add_parser("plan")
    draw.add_argument("--targets", required=True)
    draw.add_argument("--golden", nargs="+", required=True)
    draw.add_argument("--plans", nargs="+", required=True)
    draw.add_argument("--per-group", type=int, required=True)
    draw.add_argument("--seed", type=int, default=1)
    draw.add_argument("--confirm", type=float, default=3.0, help="percent of flips carried to the end")
    draw.add_argument("--only", help="file of flip numbers; the plan keeps these alone")
    report = sub.add_parser("summary")
    report.add_argument("--name", required=True)
    report.add_argument("--plans", nargs="+", required=True)
    report.add_argument("--results", nargs="+", required=True)
    report.add_argument("--targets")
    report.add_argument("--only", help="file of flip numbers; the summary covers these alone")
    report.add_argument("--target", type=float, default=0.0)
    report.add_argument("--retry-limit", type=int, default=0)
    report.add_argument("--cost-check", action="store_true")
    report.add_argument("--min-confirm", type=float, default=2.0)
    args = parser.parse_args()
    if args.command == "plan":
        if len(args.golden) != len(args.plans):
            sys.exit("campaign: one plan file per golden file")
        plan(args)
        return 0
    return summary(args)


if __name__ == "__main__":
    sys.exit(main())
