#!/usr/bin/env python3
# ============================================================================
# mutants.py : Deliberate test bugs for the tree search testbench
# ============================================================================
"""Applies each deliberate test bug below to a copy of the engine RTL in
build/tse/mutants, builds the testbench against the copy and runs three
benches. A mutant is killed when a bench reports a failure or a failed
assertion. The product RTL is never changed."""

import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
BUILD = ROOT / "build" / "tse" / "mutants"

# ============================================================================
# Deliberate test bugs: file, original text, mutated text, description
# ============================================================================

MUTANTS = [
    ("sit_tse_expand.sv", "(s3_diff[CENTER_OFFSET+1] != '0) &&", "1'b1 &&",
     "correction at d0 = g instead of d0 > g"),
    ("sit_tse_expand.sv", "(!s3_best_diff[DIFF_W-1] || !s3_down_ok)",
     "(s3_best_diff[DIFF_W-1] || !s3_down_ok)", "second child on the wrong side"),
    ("sit_tse_expand.sv", "s3_diff[CENTER_OFFSET-1][DIFF_W-1] && s3_room_down[1]",
     "s3_diff[CENTER_OFFSET][DIFF_W-1] && s3_room_down[1]", "downward correction from d0 < 0"),
    ("sit_tse_expand.sv", "({1'b0, max_index(s2_child_bits)} + 7'd1);",
     "({1'b0, max_index(s2_child_bits)} + 7'd2);", "room above the top point"),
    ("sit_tse_expand.sv", "({1'b0, s2_start} + 7'(offset)) > 7'd1;",
     "({1'b0, s2_start} + 7'(offset)) > 7'd0;", "room below the bottom point"),
    ("sit_tse_expand.sv", "return (!fits || (|total[2*SQUARE_W:PED_W+20]))",
     "return ((|total[2*SQUARE_W:PED_W+20]))", "wide increments not saturated"),
    ("sit_tse_expand.sv", "return {m_odd, m_odd};", "return {m_odd, 1'b0};",
     "sign of the Q-axis coupling into I levels"),
    ("sit_tse_expand.sv", "if (value[PROD_W-1:CTR_W-1] == '0 || value[PROD_W-1:CTR_W-1] == '1)",
     "if (value[PROD_W-1:CTR_W] == '0 || value[PROD_W-1:CTR_W] == '1)",
     "center saturation one bit late"),
    ("sit_tse_expand.sv", "if (value[PROD_W-1:Z_W-1] == '0 || value[PROD_W-1:Z_W-1] == '1)",
     "if (value[PROD_W-1:Z_W] == '0 || value[PROD_W-1:Z_W] == '1)",
     "residual saturation one bit late"),
    ("sit_tse.sv", "(buffer_q[exp_ctx][level].ped > leaf_ped)",
     "(buffer_q[exp_ctx][level].ped >= leaf_ped)", "pruning of ties with the new leaf"),
    ("sit_tse.sv", "(leaf_path < best_q[exp_ctx])", "(leaf_path > best_q[exp_ctx])",
     "tie-break towards the larger index vector"),
    ("sit_tse.sv", "(budget_q[slot_ctx] || cap_reached)", "(cap_reached)",
     "budget pulse ignored"),
    ("sit_tse.sv", "passes_q[slot_ctx] >= PASS_W'(cap_q[slot_ctx])",
     "passes_q[slot_ctx] > PASS_W'(cap_q[slot_ctx])", "one pass over the cap"),
    ("sit_tse.sv", "deadline_q[c] <= deadline_q[c] || stop_deadline[c];",
     "deadline_q[c] <= stop_deadline[c];", "deadline pulse not held"),
    ("sit_tse.sv", "budget_stop_q[slot_ctx]   <= has_node && !deadline_q[slot_ctx];",
     "budget_stop_q[slot_ctx]   <= !deadline_q[slot_ctx];", "budget flag on natural completion"),
    ("sit_tse.sv", "!slot_before(tag_q[1].slot, tag_q[0].slot)",
     "slot_before(tag_q[1].slot, tag_q[0].slot)", "result order within contexts 0 and 1"),
    ("sit_tse.sv", "(exp_best_ped <= radius);", "(exp_best_ped < radius);",
     "best child on the radius not forwarded"),
    ("sit_tse.sv", "!(leaf_accepted && (ped > leaf))", "!(leaf_accepted && (ped >= leaf))",
     "new nodes on the new radius dropped"),
    ("sit_tse.sv", "    waiting = busy_q;", "    waiting = busy_q & ended_q;",
     "newer ended result offered ahead of an older search"),
    ("sit_tse.sv", "if (fire && (beat_q == 2'd3)) busy_q[out_ctx] <= 1'b0;",
     "if (fire && (beat_q == 2'd2)) busy_q[out_ctx] <= 1'b0;", "context freed before beat 3"),
]

BENCHES = [
    ["+mode=3", "+seed=41", "+loads=600", "+ready=90", "+rate=40"],
    ["+mode=-1", "+seed=61", "+loads=800", "+ready=70", "+rate=50"],
    ["+mode=0", "+seed=11", "+loads=600", "+ready=100", "+rate=40"],
]

RESULT = re.compile(r"^tse: (\d+) passed, (\d+) failed", re.M)


def run_bench(binary):
    failures = 0
    for args in BENCHES:
        try:
            done = subprocess.run([str(binary)] + args, capture_output=True, text=True,
                                  timeout=300)
        except subprocess.TimeoutExpired:
            return None
        found = RESULT.findall(done.stdout)
        if not found or done.returncode != 0:
            failures += 1
        else:
            failures += int(found[-1][1])
    return failures


def main():
    BUILD.mkdir(parents=True, exist_ok=True)
    killed = 0
    rows = []
    for number, (name, original, mutated, description) in enumerate(MUTANTS, 1):
        work = BUILD / f"m{number:02d}"
        shutil.rmtree(work, ignore_errors=True)
        work.mkdir(parents=True)
        for source in ("sit_pkg.sv", "sit_tse_expand.sv", "sit_tse_thresh.sv", "sit_tse.sv"):
            shutil.copy(ROOT / "rtl" / source, work / source)
        text = (work / name).read_text()
        if text.count(original) != 1:
            rows.append((number, "not applied", description))
            continue
        (work / name).write_text(text.replace(original, mutated))
        build = subprocess.run(
            ["verilator", "--binary", "--timing", "--assert", "-j", "0", "-Wno-fatal",
             "-Wno-lint", "-Wno-style", "--top-module", "tb_tse", "--Mdir",
             str(work / "obj"), "-o", "tb_tse", "-CFLAGS", "-O2 -std=c++17",
             str(work / "sit_pkg.sv"), str(work / "sit_tse_expand.sv"),
             str(work / "sit_tse_thresh.sv"), str(work / "sit_tse.sv"),
             str(ROOT / "dv" / "tse" / "tb_tse.sv"), str(ROOT / "dv" / "tse" / "tse_ref.cc")],
            capture_output=True, text=True)
        if build.returncode != 0:
            rows.append((number, "build error", description))
            continue
        failures = run_bench(work / "obj" / "tb_tse")
        if failures is None:
            rows.append((number, "time-out", description))
        elif failures > 0:
            killed += 1
            rows.append((number, f"killed ({failures} failures)", description))
        else:
            rows.append((number, "survived", description))
        print(f"m{number:02d}: {rows[-1][1]}: {description}", flush=True)

    print()
    print("Deliberate test bugs, applied to copies of the RTL")
    for number, status, description in rows:
        print(f"  m{number:02d}  {status:<24} {description}")
    print(f"{killed} of {len(MUTANTS)} killed")
    return 0 if killed == len(MUTANTS) else 1


if __name__ == "__main__":
    sys.exit(main())
