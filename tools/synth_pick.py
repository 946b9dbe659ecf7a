"""Keep the best whole-design synthesis of several seeds (make synth)."""
import re
import shutil
import sys
from pathlib import Path

VERDICT = re.compile(r"the clock of \d+ ps is (met with|missed by) (\d+) ps")
SUMMARY = re.compile(r"cells +(\d+) +estimate slack +(-?[\d.]+) ps +unrepaired slack +(-?[\d.]+) ps +(.*)")
PATH = re.compile(r"FLOW-046\] the latest path runs from (\S+) to (\S+),")


def read_try(folder):
    log = (folder / "log.txt").read_text(errors="replace") if (folder / "log.txt").exists() else ""
    summary = (folder / "summary.txt").read_text() if (folder / "summary.txt").exists() else ""
    verdicts = VERDICT.findall(log)
    figures = SUMMARY.search(summary)
    if not verdicts or not figures:
        return None
    kind, slack = verdicts[-1]
    verdict = float(slack) if kind == "met with" else -float(slack)
    path = PATH.search(log)
    return {
        "cells": int(figures.group(1)),
        "estimate": float(figures.group(2)),
        "estimate_path": figures.group(4).strip(),
        "verdict": verdict,
        "verdict_path": f"{path.group(1)} -> {path.group(2)}" if path else "not named",
    }


def main():
    top_dir = Path(sys.argv[1])
    seeds = sys.argv[2:]
    tries = {}
    for seed in seeds:
        tries[seed] = read_try(top_dir / f"seed{seed}")
        result = tries[seed]
        if result is None:
            print(f"seed {seed}: no result (summary or verdict missing)")
        else:
            print(f"seed {seed}: cells {result['cells']}  verdict {result['verdict']:.1f} ps"
                  f"  estimate {result['estimate']:.1f} ps  verdict path {result['verdict_path']}")
    done = {seed: result for seed, result in tries.items() if result is not None}
    if not done or len(done) < len(seeds):
        print("synth: FAILED, a try gave no result")
        return 1
    best_seed = max(done, key=lambda seed: (done[seed]["verdict"], done[seed]["estimate"]))
    best = done[best_seed]
    for name in ("summary.txt", "log.txt", "estimate.txt", "paths.txt", "endpoints.txt", "hps_top.v"):
        shutil.copyfile(top_dir / f"seed{best_seed}" / name, top_dir / name)
    met = best["verdict"] >= 0 and best["estimate"] >= 0
    print(f"synth: seed {best_seed} kept, verdict {best['verdict']:.1f} ps, estimate "
          f"{best['estimate']:.1f} ps ({best['estimate_path']}): {'met' if met else 'MISSED'}")
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
