#!/usr/bin/env python3
"""Draw one-line RTL mutants and print them as rows of the mutant table."""

import argparse
import random
import re
import subprocess
import sys
from pathlib import Path

# Top wiring and packages carry no logic of their own
EXCLUDED = {"wkl_pkg.sv", "wkl_tables_pkg.sv", "wkl_lbist.sv", "wkl_lbist_insys.sv",
            "wkl_lbist_hybrid.sv"}

# Test that runs each unit's RTL, a unit test wherever one builds the unit
UNIT_TEST = {
    "wkl_apb.sv": "unit_regs",
    "wkl_regs.sv": "unit_regs",
    "wkl_regs_config.sv": "unit_regs",
    "wkl_regs_copies.sv": "unit_regs",
    "wkl_regs_mbist.sv": "unit_regs",
    "wkl_report.sv": "unit_regs",
    "wkl_reset_sync.sv": "unit_sync",
    "wkl_seq.sv": "unit_seq",
    "wkl_seq_check.sv": "unit_seq",
    "wkl_seq_history.sv": "unit_seq",
    "wkl_occ.sv": "unit_occ",
    "wkl_clock_gate.sv": "unit_clock_gate",
    "wkl_quiesce.sv": "unit_quiesce",
    "wkl_cmp.sv": "unit_cmp",
    "wkl_cmp_vote.sv": "unit_cmp",
    "wkl_fifo.sv": "unit_fifo_64x8",
    "wkl_regfile_1r1w.sv": "unit_regfile_128x64",
    "wkl_sync.sv": "unit_sync",
    "wkl_prpg.sv": "unit_datapath",
    "wkl_phase_shifter.sv": "unit_datapath",
    "wkl_xctl.sv": "unit_datapath",
    "wkl_compactor.sv": "unit_datapath",
    "wkl_misr.sv": "unit_datapath",
    "wkl_decomp.sv": "unit_decomp",
    "wkl_tap.sv": "unit_tap_cdc",
    "wkl_tap_cdc.sv": "unit_tap_cdc",
    "wkl_tester_io.sv": "comp_patterns",
    "wkl_mbist.sv": "unit_mbist",
    "wkl_mbist_march.sv": "unit_mbist",
    "wkl_mbist_log.sv": "unit_mbist",
    "wkl_mbist_chain.sv": "unit_mbist",
    "wkl_mbist_collar.sv": "unit_collar",
    "wkl_fetch.sv": "unit_fetch",
    "wkl_fetch_drain.sv": "unit_fetch",
    "wkl_fetch_issue.sv": "unit_fetch",
    "wkl_fetch_check.sv": "unit_fetch",
}

# A line is control logic when one of its identifiers has one of these words as an
# underscore-separated part, and datapath otherwise
CONTROL_WORDS = {
    "state", "phase", "valid", "enable", "count", "countdown", "cycles", "req",
    "request", "ack", "acked", "start", "abort", "done", "busy", "ready", "full",
    "empty", "pointer", "settle", "timeout", "watchdog", "pulse", "pass", "push",
    "pop", "clear", "load", "advance", "step", "psel", "penable", "pready", "lock",
    "drain", "drained", "pending", "event", "accept", "allowed", "fire",
}

DECLARATION = re.compile(
    r"^\s*(localparam|parameter|typedef|logic|bit|int|wire|input|output|inout|genvar|"
    r"module|endmodule|import|function|task|for|case|unique|default|\$|`)")
IDENTIFIER = re.compile(r"[A-Za-z_][A-Za-z0-9_]*")
TYPED_DECLARATION = re.compile(r"^\s*\w+(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*\s*;$")
GENERATE_CONDITION = re.compile(r"begin\s*:\s*g_\w+$")
NONBLOCKING_TARGET = re.compile(r"^\s*[\w.\[\]:{}, ']+?\s*<=")


def operator_sites(code):
    """Return every (operator, start, end, replacement) that applies to a line of code."""
    sites = []
    skip = set()
    target = NONBLOCKING_TARGET.match(code)
    if target:
        skip.add(target.end() - 2)

    def add(name, pattern, replacement, outside_brackets=False):
        for match in re.finditer(pattern, code):
            if match.start() in skip or (match.start() + 1) in skip:
                continue
            if outside_brackets and code[:match.start()].count("[") > code[:match.start()].count("]"):
                continue
            sites.append((name, match.start(), match.end(), replacement(match)))

    add("swap == and !=", r" == ", lambda m: " != ")
    add("swap != and ==", r" != ", lambda m: " == ")
    add("swap && and ||", r" && ", lambda m: " || ")
    add("swap || and &&", r" \|\| ", lambda m: " && ")
    add("swap & and |", r" & ", lambda m: " | ")
    add("swap | and &", r" \| ", lambda m: " & ")
    add("swap < and <=", r" < ", lambda m: " <= ")
    add("swap <= and <", r" <= ", lambda m: " < ")
    add("swap > and >=", r" > ", lambda m: " >= ")
    add("swap >= and >", r" >= ", lambda m: " > ")
    add("swap + and -", r" \+ ", lambda m: " - ", outside_brackets=True)
    add("swap - and +", r" - ", lambda m: " + ", outside_brackets=True)
    add("replace 1'b1 with 1'b0", r"1'b1", lambda m: "1'b0")
    add("replace 1'b0 with 1'b1", r"1'b0", lambda m: "1'b1")
    add("remove !", r"!(?=[\w(])", lambda m: "")
    add("remove ~", r"~(?=[\w(])", lambda m: "")
    add("invert if condition", r"\bif \((.+)\) begin$",
        lambda m: "if (!(" + m.group(1) + ")) begin")
    add("index + 1", r"\[([A-Za-z_]\w*)\]", lambda m: "[" + m.group(1) + " + 1]")
    add("drop an XOR term", r" \^ [\w.']+(\[[\w:+\- ]*\])?(?=[\s;)])", lambda m: "")
    add("drop an XOR term", r"\^=", lambda m: "=")
    return sites


def changed_lines(path, commit):
    """Line numbers of a file that are new or changed since a commit."""
    diff = subprocess.run(["git", "diff", "-U0", commit, "--", str(path)],
                          capture_output=True, text=True, check=True).stdout
    numbers = set()
    for hunk in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        first = int(hunk.group(1))
        count = 1 if hunk.group(2) is None else int(hunk.group(2))
        numbers.update(range(first, first + count))
    return numbers


def candidate_lines(rtl_dir, files=None, since=None):
    """Yield (file, line number, text) for every line that takes at least one operator."""
    for path in sorted(Path(rtl_dir).glob("*.sv")):
        if path.name in EXCLUDED or (files and path.name not in files):
            continue
        changed = changed_lines(path, since) if since else None
        lines = path.read_text().splitlines()
        in_header = False
        in_asap7 = False
        stripped_counts = {}
        for text in lines:
            stripped_counts[text.strip()] = stripped_counts.get(text.strip(), 0) + 1
        for number, text in enumerate(lines, start=1):
            code = text.split("//")[0].rstrip()
            if code.lstrip().startswith("module "):
                in_header = True
            if in_header:
                if code.strip() in (");", ") ("):
                    in_header = code.strip() == ") ("
                continue
            if code.strip() == "`ifdef WKL_ASAP7":
                in_asap7 = True
            elif in_asap7 and code.strip() in ("`else", "`endif"):
                in_asap7 = False
            if in_asap7 or not code.strip() or DECLARATION.match(code):
                continue
            if TYPED_DECLARATION.match(code) or GENERATE_CONDITION.search(code):
                continue
            if "$error" in code or "$fatal" in code or "assert" in code:
                continue
            # A line that is not unique in its file can't be found again by its text
            if stripped_counts[text.strip()] != 1:
                continue
            if changed is not None and number not in changed:
                continue
            if operator_sites(code):
                yield path.name, number, text


def classify(text):
    code = text.split("//")[0]
    for identifier in IDENTIFIER.findall(code):
        if CONTROL_WORDS & set(identifier.lower().split("_")):
            return "control"
    return "datapath"


def shuffled(items, seed_text):
    """Shuffle with shuf and a fixed random source, so that a draw repeats exactly."""
    listing = "".join(item + "\n" for item in items)
    result = subprocess.run(
        ["bash", "-c", f"shuf --random-source=<(yes {seed_text})"],
        input=listing, capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--control", type=int, default=15, help="control lines to draw")
    parser.add_argument("--datapath", type=int, default=15, help="datapath lines to draw")
    parser.add_argument("--seed", default="wakatipu")
    parser.add_argument("--first-id", type=int, default=1)
    parser.add_argument("--per-file", type=int, default=2)
    parser.add_argument("--table", help="existing table, whose lines are not drawn again")
    parser.add_argument("--files", nargs="+", metavar="FILE",
                        help="draw only from these files of the RTL folder")
    parser.add_argument("--changed-since", metavar="COMMIT",
                        help="draw only lines that are new or changed since this commit")
    args = parser.parse_args()

    candidates = {"control": [], "datapath": []}
    for name, number, text in candidate_lines(args.rtl, args.files, args.changed_since):
        candidates[classify(text)].append(f"{name}:{number}")
    print(f"# candidates: {len(candidates['control'])} control, "
          f"{len(candidates['datapath'])} datapath", file=sys.stderr)

    # Rows already in the table count towards their file's share
    taken = set()
    file_share = {}
    if args.table:
        for row in Path(args.table).read_text().splitlines():
            # A row that left the table stays behind a # so that its line is not drawn again
            fields = row.lstrip("#").split("\t")
            if len(fields) < 6 or fields[0] == "id":
                continue
            taken.add((Path(fields[1]).name, fields[3]))
            if row.startswith("#"):
                continue
            key = (Path(fields[1]).name, fields[5])
            file_share[key] = file_share.get(key, 0) + 1

    if not args.table:
        print("# Deliberate test bugs. Each row is applied only to a copy of the repository by")
        print("# scripts/run_mutants.py. Drawn by scripts/draw_mutants.py, and later draws only add rows.")
        print("# A row that left the table is kept behind a # with its reason in the mutants document.")
        print("\t".join(["id", "file", "line", "old", "new", "class", "operator", "test"]))

    picker = random.Random(args.seed)
    next_id = args.first_id
    for line_class in ("control", "datapath"):
        count = 0
        for entry in shuffled(candidates[line_class], f"{args.seed}-{line_class}"):
            if count == getattr(args, line_class):
                break
            name, number = entry.split(":")
            text = (Path(args.rtl) / name).read_text().splitlines()[int(number) - 1]
            if (name, text.strip()) in taken or file_share.get((name, line_class), 0) >= args.per_file:
                continue
            file_share[(name, line_class)] = file_share.get((name, line_class), 0) + 1
            count += 1
            code = text.split("//")[0].rstrip()
            sites = operator_sites(code)
            operators = sorted({site[0] for site in sites})
            operator = picker.choice(operators)
            _, start, end, replacement = picker.choice([s for s in sites if s[0] == operator])
            new_text = code[:start] + replacement + code[end:]
            print("\t".join([f"M{next_id:02d}", f"rtl/{name}", number, text.strip(),
                             new_text.strip(), line_class, operator, UNIT_TEST[name]]))
            next_id += 1


if __name__ == "__main__":
    main()
