#!/usr/bin/env python3
"""Draws one-line RTL faults and appends them to the mutant table."""
import argparse
import os
import random
import re
import subprocess
import sys

OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r" <= ", " < "),
    (r" >= ", " > "),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r"!(?!=)", ""),
    (r"~", ""),
]

# A non-blocking assignment keeps its arrow
ASSIGNMENT = re.compile(r"^\s*[A-Za-z_][\w\[\]:+\-*. ]*<=")

UNIT_TESTS = [
    ("lpps_ing", "ing_random,ing_random_layout"),
    ("lpps_disp", "disp_directed,disp_random"),
    ("lpps_ibuf", "ibuf_random,ibuf_busy,ibuf_bank_full,ibuf_voq_same_cycle,ibuf_grant_same_cycle,ibuf_ecc"),
    ("lpps_isch", "isch_random_1,isch_onecell,isch_credit,isch_dwrr,isch_uniform"),
    ("lpps_ecred", "ecred_random_1,ecred_hold,ecred_shrink,ecred_poolmove,ecred_shares,ecred_fit_presented"),
    ("lpps_plane_csr", "plane_csr_random,plane_csr_saturate,plane_csr_reset_values,plane_csr_reset_traffic,"
     "plane_csr_lanes_up"),
    ("lpps_plane", "plane_random,plane_pair,plane_column,plane_full_load"),
    ("lpps_osch", "plane_random,plane_pair,plane_column,plane_full_load"),
    ("lpps_xpoint", "plane_random,plane_pair,plane_column,plane_full_load"),
    ("lpps_reasm", "egress_random,egress_order4,egress_full,egress_ecc_tables"),
    ("lpps_reseq", "egress_random,egress_order4,egress_b2b,egress_xoff,egress_dwrr,egress_stats,egress_ecc_tables"),
    ("lpps_csr_link", "csr_die_enable,csr_die_fatal,csr_die_lanes,csr_die_counters,csr_die_ecc,"
     "csr_die_reset,csr_die_random_links"),
    ("lpps_lane_group", "plane_die_smoke,plane_die_down,die_smoke"),
    ("lpps_port_die", "die_smoke,die_dl2_one_error,die_plane_fatal,die_dl5_held_plane"),
    ("lpps_csr", "csr_random,csr_errors,csr_same_cycle,csr_w1c,csr_rc,csr_ecc_counters,csr_error_log,csr_drain,csr_flow_stats,"
     "csr_random_32,csr_errors_32,csr_random_32_full,csr_error_log_32_full,csr_flow_stats_32_full"),
    ("lpps_fifo", "lib_fifo"),
    ("lpps_sat_counter", "lib_sat_counter"),
    ("lpps_rr_arb", "lib_rr_arb"),
    ("lpps_secded", "lib_secded"),
    ("lpps_ram", "lib_ram"),
    ("lpps_ecc_table", "ibuf_ecc,egress_ecc_tables"),
    ("lpps_rr_pick", "lib_rr_pick,isch_random_1"),
    ("lpps_slot_phase", "plane_random,isch_random_1"),
    ("lpps_link", "link_traffic,link_errors_heavy,link_fields,link_lost_nak,link_lost_frame,"
     "link_single_error,link_replay_limit,link_reset_alone_phy,link_phy_drop,link_force_down,"
     "link_bringup_plane_first,link_seen,link_traffic_plane3,link_pair_ecc"),
    ("lpps_crc32c", "link_crc,link_traffic"),
]

CONTROL = re.compile(r"\b(if|case)\b|==|!=|&&|\|\||\bvalid|\bready|state|_reg\s*<=\s*1'b")
SKIP = re.compile(r"^\s*(//|`|input|output|wire|reg|localparam|parameter|genvar|module|endmodule|end|begin|else\s*$|\)|\.)")


def candidates(path, first=1, last=None):
    rows = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            line = text.rstrip("\n")
            if number < first or (last is not None and number > last):
                continue
            if not line.strip() or SKIP.match(line):
                continue
            code = line.split("//")[0]
            body = code
            if ASSIGNMENT.match(code):
                body = code[code.index("<=") + 2:]
            ops = [(old, new) for old, new in OPERATORS if re.search(old, body)]
            if not ops:
                continue
            kind = "control" if CONTROL.search(code) else "data"
            rows.append((path, number, line, kind, ops))
    return rows


def shuf(lines, count, seed):
    source = f"/tmp/lpps_mutant_seed_{seed}"
    with open(source, "wb") as handle:
        handle.write(random.Random(seed).randbytes(1 << 16))
    out = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(lines), capture_output=True, text=True, check=True)
    return out.stdout.splitlines()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--control", type=int, default=-1)
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    pool = []
    # A file may carry a line range, rtl/lpps_isch.v:180-201
    for spec in args.files:
        path, _, span = spec.partition(":")
        first, _, last = span.partition("-")
        pool.extend(candidates(path, int(first or 1), int(last) if last else None))
    keys = {f"{p}:{n}": (p, n, line, kind, ops) for p, n, line, kind, ops in pool}

    taken = set()
    next_id = 1
    if os.path.exists(args.table):
        with open(args.table) as handle:
            for row in handle:
                if row.startswith("M"):
                    fields = row.rstrip("\n").split("\t")
                    taken.add(f"{fields[1]}:{fields[2]}")
                    next_id = max(next_id, int(fields[0][1:]) + 1)

    rng = random.Random(args.seed)
    half = args.count // 2 if args.control < 0 else args.control
    picked = []
    for kind, count in (("control", half), ("data", args.count - half)):
        names = sorted(k for k, v in keys.items() if v[3] == kind and k not in taken)
        picked.extend(shuf(names, count, args.seed + len(kind)))

    with open(args.table, "a") as handle:
        for key in picked:
            path, number, line, kind, ops = keys[key]
            old, new = rng.choice(ops)
            code = line.split("//")[0]
            if ASSIGNMENT.match(code):
                split = code.index("<=") + 2
                mutated = code[:split] + re.sub(old, new, code[split:], count=1) + line[len(code):]
            else:
                mutated = re.sub(old, new, code, count=1) + line[len(code):]
            unit = os.path.basename(path).split(".")[0]
            tests = next((t for prefix, t in UNIT_TESTS if unit.startswith(prefix)), "-")
            handle.write(f"M{next_id:02d}\t{path}\t{number}\t{kind}\t{unit}\t"
                         f"{line.strip()}\t{mutated.strip()}\t{tests}\n")
            next_id += 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
