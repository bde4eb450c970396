#!/usr/bin/env python3
# =============================================================================
# tqm_report.py : MER and SER targets of the top-level runs
# =============================================================================

import argparse
import pathlib
import re
import subprocess
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "stim"))

from tqm_theory import check_ser, esn0_for_ser  # noqa: E402

MER_MARGIN_DB = 0.5      # allowed MER shortfall against the floating-point receiver
SER_LOSS_DB = 1.0        # allowed implementation loss against theory
FLOAT_WARMUP = 20000
TARGETS_MISSED = 3       # exit status of a run whose only failures are missed targets

HEADER = (f"{'test':<14} {'ch':>3} {'qam':>4} {'Es/N0':>6} {'MER reg':>8} {'MER soft':>9} "
          f"{'reference':>10} {'symbols':>8} {'errors':>7} {'SER':>9} {'loss dB':>8} {'locks':>5} "
          f"{'lock at':>8} {'bound':>7}  verdict")


# -----------------------------------------------------------------------------
# Harness output
# -----------------------------------------------------------------------------
def parse_output(text):
    """Test name, case name, measure rows and scoreboard verdict of one run.

    The lock bound of a channel comes from the harness line that judged its
    lock time, and is 0 when the run set none.
    """
    head = re.search(r"^test (\S+) seed \d+ case (\S+)", text, re.M)
    rows = []
    bounds = {int(match.group(1)): int(match.group(2)) for match in
              re.finditer(r"^lock channel (\d+) .* bound (\d+)", text, re.M)}
    for line in text.splitlines():
        if line.startswith("measure "):
            words = line.split()[1:]
            rows.append({key: float(value) for key, value in zip(words[::2], words[1::2])})
            rows[-1]["bound"] = bounds.get(int(rows[-1]["channel"]), 0)
    passed = re.search(r"^PASS$", text, re.M) is not None
    test, case = (head.group(1), head.group(2)) if head else (None, None)
    return test, case, rows, passed


def float_mer(folder, channels):
    """MER per channel of the floating-point receiver on a stimulus folder."""
    result = subprocess.run(
        [sys.executable, str(HERE.parent / "stim" / "tqm_float_rx.py"), str(folder),
         "--warmup", str(FLOAT_WARMUP), "--jobs", "2", "--channels", *map(str, channels)],
        capture_output=True, text=True, check=True)
    mer = {}
    for line in result.stdout.splitlines():
        words = line.split()
        if len(words) >= 5 and words[0].isdigit():
            mer[int(words[0])] = float(words[4])
    return mer


# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------
def judge(test, case, rows, stim):
    """Table lines, missed targets and unjudged targets of one run.

    MER runs are those whose test name starts with "mer" and are held to the
    floating-point receiver. SER runs add the errors of all their channels and
    are held to theory.
    """
    lines, missed, faults = [], [], []
    reference = float_mer(stim / case, [int(row["channel"]) for row in rows]) \
        if test.startswith("mer") else {}
    totals = {}
    for row in rows:
        channel, order, esn0 = int(row["channel"]), int(row["qam"]), row["esn0_db"]
        verdict, ref_text, loss_text = "ok", "-", "-"
        if test.startswith("mer"):
            ref = reference.get(channel)
            ref_text = f"{ref:.2f}" if ref is not None else "missing"
            if ref is None:
                verdict = "no reference"
                faults.append(f"FAILURE {test} channel {channel}: the floating-point receiver gave no MER")
            elif min(row["mer_soft_db"], row["mer_reg_db"]) < ref - MER_MARGIN_DB:
                verdict = "MER short"
                missed.append(
                    f"TARGET MISSED {test} channel {channel}: MER register {row['mer_reg_db']:.2f} dB, "
                    f"from soft {row['mer_soft_db']:.2f} dB, floating-point receiver {ref_text} dB, "
                    f"allowed shortfall {MER_MARGIN_DB} dB")
        if row["symbols"] > 0 and row["errors"] > 0:
            loss_text = f"{esn0 - esn0_for_ser(order, row['errors'] / row['symbols']):.2f}"
        locked_at, bound = int(row.get("locked_at", -1)), int(row["bound"])
        if row["symbols"] <= 0 or locked_at < 0:
            verdict = "no lock"
            missed.append(f"TARGET MISSED {test} channel {channel}: never locked")
        elif bound and locked_at > bound:
            verdict = "late lock"
            missed.append(f"TARGET MISSED {test} channel {channel}: locked after {locked_at} symbols, "
                          f"bound {bound}")
        key = (order, esn0)
        errors, symbols = totals.get(key, (0, 0))
        totals[key] = (errors + int(row["errors"]), symbols + int(row["symbols"]))
        lines.append(f"{test:<14} {channel:>3} {order:>4} {esn0:>6.1f} {row['mer_reg_db']:>8.2f} "
                     f"{row['mer_soft_db']:>9.2f} {ref_text:>10} {int(row['symbols']):>8} "
                     f"{int(row['errors']):>7} {row['ser']:>9.2e} {loss_text:>8} {int(row.get('locks', 0)):>5} "
                     f"{locked_at:>8} {bound if bound else '-':>7}  {verdict}")

    if test.startswith("ser"):
        locked = sum(1 for row in rows if row["symbols"] > 0)
        for (order, esn0), (errors, symbols) in totals.items():
            if symbols == 0:
                lines.append(f"{test:<14} total: no channel locked")
                missed.append(f"TARGET MISSED {test}: no channel locked")
                continue
            agrees, details = check_ser(order, esn0, errors, symbols, loss_db=SER_LOSS_DB)
            low, high = details["interval"]
            text = (f"{errors} errors in {symbols} symbols on {locked} of {len(rows)} channels, "
                    f"SER {errors / symbols:.2e} (99% {low:.2e} to {high:.2e}), theory "
                    f"{details['theory']:.2e} to {details['theory_with_loss']:.2e} with "
                    f"{SER_LOSS_DB} dB loss")
            lines.append(f"{test:<14} total {text}: {'agrees' if agrees else 'differs'}")
            loss = (f"{esn0 - esn0_for_ser(order, errors / symbols):.2f} dB" if errors
                    else "below the resolution of the run")
            lines.append(f"{test:<14} {order}-QAM at {esn0:.1f} dB: implementation loss {loss}, "
                         f"allowance {SER_LOSS_DB:.1f} dB")
            if not agrees:
                missed.append(f"TARGET MISSED {test}: {text}")
    return lines, missed, faults


# -----------------------------------------------------------------------------
# Modes
# -----------------------------------------------------------------------------
def run_one(command, stim):
    """Runs the harness, passes its output on, and judges its targets.

    The exit status is 0 when the run passed and met every target, and
    TARGETS_MISSED when its only failures are missed targets of the harness
    or of this report.
    """
    output = []
    with subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True) as process:
        for line in process.stdout:
            sys.stdout.write(line)
            sys.stdout.flush()
            output.append(line)
    test, case, rows, passed = parse_output("".join(output))
    harness = process.returncode
    if not rows or case is None:
        print("no measurement in the run")
        return 1
    lines, missed, faults = judge(test, case, rows, stim)
    print(HEADER)
    print("\n".join(lines))
    for line in missed + faults:
        print(line)
    missed_any = bool(missed) or harness == TARGETS_MISSED
    print("targets not all judged" if faults else "targets missed" if missed_any else "targets met")
    if faults or harness not in (0, TARGETS_MISSED) or (harness == 0 and not passed):
        return 1
    return TARGETS_MISSED if missed_any else 0


def report(logs, stim):
    """Table over the logs of the long runs."""
    ok = True
    print(HEADER)
    for log in logs:
        name = log.parent.name.removeprefix("top-")
        text = log.read_text() if log.exists() else ""
        test, case, rows, passed = parse_output(text)
        if not rows or case is None:
            print(f"{name:<14} no measurement in {log}")
            ok = False
            continue
        if not passed:
            print(f"{name:<14} the scoreboard failed, so its beats are measured but not trusted")
            ok = False
        lines, missed, faults = judge(test, case, rows, stim)
        print("\n".join(lines))
        for line in missed + faults:
            print(line)
        ok &= not missed and not faults
    print("PASS" if ok else "FAIL")
    return 0 if ok else 1


def main():
    parser = argparse.ArgumentParser(description="MER and SER targets of the top-level runs")
    parser.add_argument("--stim", type=pathlib.Path, required=True, help="parent of the case folders")
    parser.add_argument("--run", action="store_true",
                        help="run the harness command after -- and judge its targets")
    parser.add_argument("rest", nargs=argparse.REMAINDER,
                        help="harness logs, or with --run the harness command")
    args = parser.parse_args()
    rest = args.rest[1:] if args.rest[:1] == ["--"] else args.rest
    if not rest:
        parser.error("no log or command given")
    if args.run:
        return run_one(rest, args.stim)
    return report([pathlib.Path(path) for path in rest], args.stim)


if __name__ == "__main__":
    sys.exit(main())
