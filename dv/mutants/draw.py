#!/usr/bin/env python3
"""Draw mutant lines with shuf and append them to the mutant table."""
import argparse
import fnmatch
import math
import re
import subprocess
import sys
import tempfile
from pathlib import Path

SKIP_FILES = {"nh_pkg.sv", "nh_smt_proof.sv"}

# Catching testbench by file name; the runner knows how to build and run each
TESTS = {
    "tb_rename": ["nh_rename*.sv", "nh_freelist*.sv", "nh_refcount.sv"],
    "tb_rob": ["nh_rob*.sv", "nh_recover.sv", "nh_ram_1r1w.sv"],
    "tb_sched": ["nh_sched*.sv", "nh_age_matrix.sv", "nh_replay.sv"],
    "nh_lsq_tb": ["nh_lq*.sv", "nh_sq.sv"],
    "tb_sb": ["nh_sb.sv"],
    "tb_reconfig": ["nh_regs.sv", "nh_reconfig.sv"],
    "tb_mdp": ["nh_mdp*.sv"],
    "top": ["nh_smt.sv"],
}

DECLARATION = re.compile(
    r"^\s*(automatic\s+)?(logic|wire|reg|bit|int|integer|byte|input|output|inout|parameter|"
    r"localparam|typedef|module|endmodule|import|function|endfunction|task|endtask|package|"
    r"genvar|(\w+::)?\w+_[te])\b")
STRUCTURE = re.compile(
    r"^\s*(end\b|begin\b|endcase|endgenerate|else\s*(begin)?\s*(:.*)?$|always_ff|always_comb|"
    r"always_latch|for\s*\(|\)\s*;|\);|\w+\s*#\s*\($|\)\s*\w+\s*\(|\.\w+\s*\()")
CONTROL_NAME = re.compile(
    r"(valid|ready|take|stall|busy|done|full|empty|state|stop|flush|kill|grant|req|hit|miss|"
    r"alive|live|first|select|block|ok|pending|commit|wake|poison|confirm|release|restart|"
    r"error|refused|legal|accept|drained|retain|region|stale|send|sent|access|mapped|only|known|"
    r"active|violation|mispredict|exc|serial|seen|killed|can|now|end|flag|mode|policy|wait|"
    r"resend|bounce|reserve|idle|quiet|ordered|older|younger|allow|enable|keep|eligible|rr|"
    r"turn|pick|arb|match|overlap|cover|evict|leave)", re.I)


def unit_test(name):
    for test, patterns in TESTS.items():
        if any(fnmatch.fnmatch(name, pattern) for pattern in patterns):
            return test
    return None


def balanced_if(line):
    match = re.search(r"\bif\s*\(", line)
    if not match:
        return None
    depth = 0
    for index in range(match.end() - 1, len(line)):
        depth += {"(": 1, ")": -1}.get(line[index], 0)
        if depth == 0:
            return match.end() - 1, index
    return None


def operators(line, in_reset):
    """Mutated text for each operator of the fixed list that applies."""
    code = line.split("//")[0]
    found = {}
    if in_reset:
        for old, new in (("'0", "'1"), ("'1", "'0"), ("1'b0", "1'b1"), ("1'b1", "1'b0")):
            match = re.search(r"<=\s*" + re.escape(old) + r"\s*;", code)
            if match:
                found["reset_value"] = code[:match.start()] + "<= " + new + ";" + code[match.end():]
                break
        return found
    if "==" in code:
        found["eq_ne"] = code.replace("==", "!=", 1)
    elif "!=" in code:
        found["eq_ne"] = code.replace("!=", "==", 1)
    if "&&" in code:
        found["and_or"] = code.replace("&&", "||", 1)
    elif "||" in code:
        found["and_or"] = code.replace("||", "&&", 1)
    match = re.search(r"!(?!=)", code)
    if match:
        found["drop_not"] = code[:match.start()] + code[match.end():]
    match = re.search(r"(?<![<>=!|])(<|>)(?![<>=])", code)
    assignment = re.match(r"^\s*[\w\[\]\.\s:+\-*']+<=", code)
    if match and not assignment:
        found["lt_le"] = code[:match.end()] + "=" + code[match.end():]
    elif re.search(r"[^<>]>=", code):
        found["lt_le"] = re.sub(r"(?<=[^<>])>=", ">", code, count=1)
    match = re.search(r"(==|!=|<=|>=|(?<![<>])<(?![<>])|(?<![<>])>(?![<>]))\s*(\d+'d)?(\d+)\b(?!')",
                      code)
    if match and not (assignment and match.group(1) == "<="):
        value = int(match.group(3)) + 1
        found["const_off_by_one"] = (code[:match.start(3)] + str(value) + code[match.end(3):])
    sides = balanced_if(code)
    if sides:
        start, end = sides
        found["invert_cond"] = code[:start] + "(!" + code[start:end + 1] + ")" + code[end + 1:]
    match = re.search(r"\s([+-])\s", code)
    if match:
        swap = "-" if match.group(1) == "+" else "+"
        found["plus_minus"] = code[:match.start(1)] + swap + code[match.end(1):]
    for old, new in (("1'b0", "1'b1"), ("1'b1", "1'b0")):
        if old in code:
            found["const_flip"] = code.replace(old, new, 1)
            break
    return {name: text for name, text in found.items() if text != code}


def candidates(root):
    """Each logic line of the units with its class and applicable operators."""
    lines = []
    for path in sorted((root / "rtl").glob("*.sv")):
        if path.name in SKIP_FILES:
            continue
        test = unit_test(path.name)
        if test is None:
            sys.exit(f"draw: {path.name} has no catching test")
        assertions = False
        reset_indent = None
        comment = False
        statement = ""
        for number, text in enumerate(path.read_text().splitlines(), 1):
            stripped = text.strip()
            if comment:
                comment = "*/" not in stripped
                continue
            if stripped.startswith("/*"):
                comment = "*/" not in stripped
                continue
            if stripped.startswith("`ifndef SYNTHESIS"):
                assertions = True
            if assertions:
                assertions = not stripped.startswith("`endif")
                continue
            indent = len(text) - len(text.lstrip())
            if reset_indent is not None and indent <= reset_indent and stripped.startswith("end"):
                reset_indent = None
            if re.match(r"if \(!rst_ni\) begin", stripped):
                reset_indent = indent
                continue
            if (not stripped or stripped.startswith("//") or stripped.startswith("`")
                    or DECLARATION.match(text) or STRUCTURE.match(text)
                    or re.search(r"\b(assert|assume|cover|\$error|\$fatal|\$display)\b", text)
                    or re.search(r"\bbegin\s*:\s*g", text)):
                continue
            single_reset = re.match(r"if \(!rst_ni\)\s+\w", stripped)
            found = operators(text, reset_indent is not None or bool(single_reset))
            if not found:
                continue
            target = re.match(r"^\s*(?:assign\s+)?([\w\.\[\]]+)\s*(?:<=|=)", text)
            if target or re.search(r"\b(if|case)\b", text):
                statement = text
            control = (bool(re.search(r"\b(if|case|else)\b|\?", statement))
                       or reset_indent is not None
                       or bool(target and CONTROL_NAME.search(target.group(1)))
                       or (not target and bool(CONTROL_NAME.search(statement.split("=")[0]))))
            lines.append({"file": f"rtl/{path.name}", "line": number, "text": text,
                          "class": "control" if control else "data", "test": test,
                          "ops": found})
    return lines


def changed_lines(root, revision):
    """File and line of every rtl/ line added or changed since a revision."""
    result = subprocess.run(["git", "diff", "-U0", "--no-color", revision, "--", "rtl/"],
                            cwd=root, capture_output=True, text=True)
    if result.returncode:
        sys.exit(f"draw: git diff {revision} failed: {result.stderr.strip()}")
    lines = set()
    name = None
    for raw in result.stdout.splitlines():
        if raw.startswith("+++ "):
            name = None if raw == "+++ /dev/null" else raw[6:]
            continue
        if not raw.startswith("@@"):
            continue
        hunk = re.match(r"^@@ -\d+(?:,\d+)? \+(\d+)(?:,(\d+))? @@", raw)
        if not hunk:
            sys.exit(f"draw: unparsed diff line: {raw[:60]}")
        if name is None:
            continue
        start, count = int(hunk.group(1)), int(hunk.group(2) or 1)
        lines.update((name, number) for number in range(start, start + count))
    return lines


def shuffle(items, seed):
    """Order items with shuf, seeded when a seed is given."""
    command = ["shuf"]
    with tempfile.NamedTemporaryFile("w") as source:
        if seed is not None:
            source.write(f"{seed}\n" * 65536)
            source.flush()
            command.append(f"--random-source={source.name}")
        result = subprocess.run(command, input="\n".join(items) + "\n", capture_output=True,
                                text=True, check=True)
    return [item for item in result.stdout.splitlines() if item]


HEADER = """\
# Deliberate test bugs. Each row is a one-line fault that the mutant runner
# applies to a copy of rtl/ in the build folder, never to the design itself.
# Rows are added by dv/mutants/draw.py and leave only when the mutant does not
# build or its line is gone. Tab-separated columns:
# id  file  line  class  operator  test  old text  new text
"""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed")
    parser.add_argument("--root", default=".")
    parser.add_argument("--test", help="draw only lines that this testbench catches")
    parser.add_argument("--since", metavar="REV",
                        help="draw only lines added or changed since this revision")
    args = parser.parse_args()
    root = Path(args.root).resolve()
    table = Path(args.table)

    rows = []
    if table.exists():
        rows = [raw.split("\t") for raw in table.read_text().splitlines()
                if raw and not raw.startswith("#")]
    taken = {(row[1], row[6]) for row in rows}
    changed = changed_lines(root, args.since) if args.since else None
    every = candidates(root)
    pool = [entry for entry in every if (entry["file"], entry["text"]) not in taken
            and args.test in (None, entry["test"])
            and (changed is None or (entry["file"], entry["line"]) in changed)]
    if not pool:
        sys.exit(f"draw: no candidate lines for {args.test or args.since}")
    tests = sorted({entry["test"] for entry in pool})

    # Half of the draw from control lines, and at most an even share per unit
    picked = []
    for kind, count in (("control", args.count // 2), ("data", args.count - args.count // 2)):
        share = math.ceil(count / len(tests))
        keys = [f"{entry['file']}:{entry['line']}" for entry in pool if entry["class"] == kind]
        used = {test: 0 for test in tests}
        chosen = []
        for key in shuffle(keys, args.seed and f"{args.seed}{kind}"):
            entry = next(e for e in pool if f"{e['file']}:{e['line']}" == key)
            if used[entry["test"]] < share:
                used[entry["test"]] += 1
                chosen.append(entry)
            if len(chosen) == count:
                break
        if len(chosen) < count:
            sys.exit(f"draw: only {len(chosen)} {kind} lines for {count}")
        picked += chosen

    next_id = 1 + max((int(row[0][1:]) for row in rows), default=0)
    fresh = not table.exists() or table.stat().st_size == 0
    with table.open("a") as out:
        if fresh:
            out.write(HEADER)
        for entry in picked:
            ops = sorted(entry["ops"])
            operator = shuffle(ops, args.seed and f"{args.seed}{entry['line']}")[0]
            new = entry["ops"][operator]
            out.write("\t".join([f"m{next_id:02d}", entry["file"], str(entry["line"]),
                                 entry["class"], operator, entry["test"], entry["text"],
                                 new]) + "\n")
            next_id += 1
    print(f"draw: {len(picked)} rows added to {table} from {len(pool)} candidate lines "
          f"of {len(every)}")


if __name__ == "__main__":
    main()
