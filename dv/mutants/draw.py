#!/usr/bin/env python3
"""Draw one-line RTL mutants into dv/mutants/mutants.tsv."""

import argparse
import hashlib
import random
import re
import subprocess
import sys
import tempfile
from collections import Counter, defaultdict
from pathlib import Path

from table import ROOT, TABLE, append_rows, read_table, unit_of, unit_stems

# name endings that mark control state even when the signal is a vector
CONTROL_WORDS = {"state", "step", "count", "cnt", "en", "enable", "valid", "ready", "grant", "req"}
SUFFIXES = {"reg", "next", "q", "d"}

DEPTH_TOKEN = re.compile(r"\b(begin|case|casez|casex|end|endcase)\b")
DECLARATION = re.compile(r"(reg|integer|genvar|localparam|parameter|input|output|inout)\b")
LOOP = re.compile(r"(for|while|repeat|forever)\b")
LABEL = re.compile(r"(default|[\w`']+(\s*,\s*[\w`']+)*)\s*:(?!:)")
DECLARED = re.compile(r"\s*(?:(?:input|output|inout)\s+)?(?:wire|reg)\b\s*(?:signed\b\s*)?"
                      r"(\[[^\]]*\])?([^;=]*)")
COUNTER = re.compile(r"\b(\w+)\s*<?=\s*\1\s*[-+]\s*\d+'[dhb]\w+\s*;")
RESET_ONLY = re.compile(r"!\s*rst_n")
CONSTANT = re.compile(r"\b(\d+)'([dhb])([0-9a-fA-F]+)\b")
BIT_SELECT = re.compile(r"\b[A-Za-z_]\w*\[\d+\]")
SCALAR = re.compile(r"(?<![\w`'.])[A-Za-z_]\w*\b(?!\s*\[)")
REPEAT_COUNT = re.compile(r"\{\s*(\([^{}]*\))\s*\{")


# Operators
def binary(old, new):
    pattern = re.compile(r"(?<=\s)" + re.escape(old) + r"(?=\s)")
    return lambda span: [(m.start(), m.end(), new) for m in pattern.finditer(span)]


def off_by_one(span):
    found = []
    for m in CONSTANT.finditer(span):
        width, base, digits = int(m.group(1)), m.group(2), m.group(3)
        radix = {"d": 10, "h": 16, "b": 2}[base]
        try:
            value = int(digits, radix)
        except ValueError:
            continue
        value = value + 1 if value + 1 < 1 << width else value - 1
        if value < 0:
            continue
        text = {"d": str(value), "h": f"{value:x}", "b": f"{value:b}"}[base]
        if base != "d":
            text = text.zfill(len(digits))
        found.append((m.start(), m.end(), f"{width}'{base}{text}"))
    return found


def swap_arms(span):
    if span.count("?") != 1:
        return []
    question = span.index("?")
    depth = 0
    colon = None
    for index in range(question + 1, len(span)):
        char = span[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
            if depth < 0:
                break
        elif char in ":;," and depth == 0:
            if char == ":" and colon is None:
                colon = index
            elif char != ":":
                break
    else:
        return []
    if colon is None:
        return []
    true_arm = span[question + 1:colon].strip()
    false_arm = span[colon + 1:index].strip()
    if not true_arm or not false_arm or true_arm == false_arm:
        return []
    return [(question, index, f"? {false_arm} : {true_arm}")]


def stuck_at(span, scalars):
    """A bit select or a one-bit signal on the right-hand side held at 0 or 1."""
    found = [m.span() for m in BIT_SELECT.finditer(span)]
    found += [m.span() for m in SCALAR.finditer(span) if m.group(0) in scalars]
    return [(start, end, value) for start, end in found for value in ("1'b0", "1'b1")]


def drop(pattern):
    compiled = re.compile(pattern)
    return lambda span: [(m.start(), m.end(), "") for m in compiled.finditer(span)]


OPERATORS = {
    "eq": binary("==", "!="),
    "ne": binary("!=", "=="),
    "land": binary("&&", "||"),
    "lor": binary("||", "&&"),
    "and": binary("&", "|"),
    "or": binary("|", "&"),
    "xor": binary("^", "~^"),
    "add": binary("+", "-"),
    "sub": binary("-", "+"),
    "lt": binary("<", "<="),
    "le": binary("<=", "<"),
    "gt": binary(">", ">="),
    "ge": binary(">=", ">"),
    "shl": binary("<<", ">>"),
    "shr": binary(">>", "<<"),
    "not": drop(r"!(?!=)"),
    "inv": drop(r"~(?![&|^])"),
    "const": off_by_one,
    "mux": swap_arms,
}


# Line scanner
def blank_comments(lines):
    """Blank out comments, keeping every code character at its column."""
    in_block = False
    for text in lines:
        code = list(text)
        index = 0
        while index < len(text):
            if in_block:
                end = text.find("*/", index)
                stop = len(text) if end < 0 else end + 2
                code[index:stop] = " " * (stop - index)
                in_block = end < 0
                index = stop
            elif text.startswith("//", index):
                code[index:] = " " * (len(text) - index)
                break
            elif text.startswith("/*", index):
                in_block = True
            else:
                index += 1
        yield "".join(code)


def scan_to(code, start, stop_chars):
    """First index at or after start where a stop char sits at bracket depth 0."""
    depth = 0
    for index in range(start, len(code)):
        char = code[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
            if depth < 0:
                return index
        elif depth == 0 and char in stop_chars:
            return index
    return None


def assignment(code, start, procedural):
    """Span of the target and of the value of an assignment, or None."""
    index = start
    while True:
        index = scan_to(code, index, "=<")
        if index is None or code[index] in ")]}":
            return None
        pair = code[index:index + 2]
        if procedural and pair == "<=":
            return index, index + 2
        before = code[index - 1] if index else ""
        if code[index] == "=" and pair != "==" and before not in "=!<>":
            return index, index + 1
        index += 2 if pair in ("==", "<=") else 1


def signals(codes):
    """Declared widths as {name: vector or array} and the self-stepping counters."""
    vectors = {}
    counters = set()
    for code in codes:
        declared = DECLARED.match(code)
        if declared:
            for item in declared.group(2).split(","):
                name = re.match(r"\s*([A-Za-z_]\w*)\s*(\[)?", item)
                if name:
                    vectors[name.group(1)] = bool(declared.group(1) or name.group(2))
        counters.update(COUNTER.findall(code))
    return vectors, counters


def target_kind(target, known):
    """Control for a one-bit target, an FSM state, a counter or an enable vector."""
    vectors, counters = known
    target = re.sub(r"^\s*(wire|assign)\b\s*(signed\b\s*)?(\[[^\]]*\])?", "", target)
    found = re.match(r"\s*([A-Za-z_]\w*)\s*(\[[^\]]*\])?\s*$", target)
    if not found:
        return "data"
    name, select = found.groups()
    words = [w for w in name.split("_") if w not in SUFFIXES] or [name]
    if name in counters or words[-1] in CONTROL_WORDS:
        return "control"
    one_bit = not vectors.get(name, False) or (select is not None and ":" not in select)
    return "control" if one_bit else "data"


def peel(code):
    """Skip leading end, else, begin and case item labels."""
    index = len(code) - len(code.lstrip())
    while True:
        rest = code[index:]
        word = re.match(r"(end|else|begin)\b\s*(:\s*\w+\s*)?", rest)
        label = LABEL.match(rest)
        if word:
            index += word.end()
        elif label and "?" not in label.group(0):
            index += label.end()
            index += len(code[index:]) - len(code[index:].lstrip())
        else:
            return index


def candidates(codes, known):
    """Yield (line, kind, span) for code lines of always blocks and assigns."""
    region = None
    depth = 0
    pending = None
    for number, code in enumerate(codes, 1):
        text = code.strip()
        if not text:
            continue
        end = len(code.rstrip())
        first = len(code) - len(code.lstrip())

        # statement or condition carried over from the line above
        if pending:
            kind, closer = pending
            stop = scan_to(code, first, "") if closer == ")" else None
            yield number, kind, (first, stop if stop is not None else end)
            if (closer == ";" and ";" in code) or (closer == ")" and stop is not None):
                pending = None
            if region == "always":
                depth += sum(1 if t in ("begin", "case", "casez", "casex") else -1
                             for t in DEPTH_TOKEN.findall(code))
                region = region if depth > 0 else None
            elif pending is None:
                region = None
            continue

        if region is None:
            if re.match(r"always\b", text):
                region = "always"
                depth = 0
            elif re.match(r"assign\b", text) or (
                    re.match(r"wire\b", text) and assignment(code, first, False)):
                found = assignment(code, first, False)
                if found:
                    kind = target_kind(code[first:found[0]], known)
                    yield number, kind, (found[1], end)
                    if ";" not in code:
                        region, pending = "assign", (kind, ";")
                continue
            else:
                continue

        if region == "always" and not re.match(r"always\b", text):
            start = peel(code)
            rest = code[start:]
            condition = re.match(r"(if|case|casez|casex)\s*\(", rest)
            if condition:
                open_paren = start + condition.end()
                close = scan_to(code, open_paren, "")
                inside = code[open_paren:close if close is not None else end]
                if not RESET_ONLY.fullmatch(inside.strip()):
                    yield number, "control", (open_paren, close if close is not None else end)
                if close is None:
                    pending = ("control", ")")
            elif rest.strip() and not LOOP.match(rest) and not DECLARATION.match(rest):
                found = assignment(code, start, True)
                if found:
                    kind = target_kind(code[start:found[0]], known)
                    yield number, kind, (found[1], end)
                    if ";" not in code:
                        pending = (kind, ";")

        depth += sum(1 if t in ("begin", "case", "casez", "casex") else -1
                     for t in DEPTH_TOKEN.findall(code))
        if depth <= 0 and (";" in code or "end" in DEPTH_TOKEN.findall(code)):
            region = None


def mutations(code, span, is_condition, scalars):
    """Applicable faults, as {operator: [(start, end, replacement), ...]}."""
    text = code[span[0]:span[1]]
    found = {}
    for name, operator in OPERATORS.items():
        edits = [(span[0] + a, span[0] + b, new) for a, b, new in operator(text)]
        if edits:
            found[name] = edits
    stuck = [(span[0] + a, span[0] + b, new) for a, b, new in stuck_at(text, scalars)]
    if stuck:
        found["stuck"] = stuck

    # a changed repeat count only pads or trims zeros, which is mostly no fault
    counts = [m.span(1) for m in REPEAT_COUNT.finditer(code)]
    for name in list(found):
        found[name] = [e for e in found[name] if not any(a <= e[0] < b for a, b in counts)]
        if not found[name]:
            del found[name]
    if is_condition:
        found["cond"] = [(span[0], span[1], f"!({text.strip()})")]
    return found


def collect():
    stems = unit_stems()
    lines = []
    for path in sorted((ROOT / "rtl").glob("kl_*.v")):
        if path.stem == "kl_top":
            continue
        source = path.read_text().splitlines()
        codes = list(blank_comments(source))
        known = signals(codes)
        scalars = {name for name, vector in known[0].items() if not vector}
        for number, kind, span in candidates(codes, known):
            code = codes[number - 1]
            if span[0] >= span[1] or "\t" in source[number - 1]:
                continue
            is_condition = (kind == "control" and code[span[0] - 1] == "("
                            and code[span[1]:span[1] + 1] == ")"
                            and re.match(r"if\s*\(", code[peel(code):]) is not None)
            found = mutations(code, span, is_condition, scalars)
            if found:
                lines.append({"file": f"rtl/{path.name}", "line": number, "kind": kind,
                              "unit": unit_of(path.name, stems), "text": source[number - 1],
                              "faults": found})
    return lines


def added_lines(rev):
    """(file, line) of every line of rtl/ that the working tree adds since rev."""
    diff = subprocess.run(["git", "diff", "-U0", rev, "--", "rtl"], cwd=ROOT, check=True,
                          capture_output=True, text=True).stdout
    added = set()
    path = None
    for text in diff.splitlines():
        if text.startswith("+++ "):
            path = text[6:] if text.startswith("+++ b/") else None
        elif text.startswith("@@") and path:
            hunk = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", text)
            first, count = int(hunk.group(1)), int(hunk.group(2) or 1)
            added.update((path, first + offset) for offset in range(count))
    return added


def shares(counts, total):
    """Split total over the units in proportion to counts (largest remainder)."""
    whole = sum(counts.values())
    exact = {unit: total * count / whole for unit, count in counts.items()}
    share = {unit: int(value) for unit, value in exact.items()}
    left = total - sum(share.values())
    for unit in sorted(exact, key=lambda u: (share[u] - exact[u], u))[:left]:
        share[unit] += 1
    return share


def shuffle(keys, seed):
    # shuf reads its randomness from a stream derived from the seed, so the same
    # seed and candidate list give the same draw on any machine with coreutils
    stream = hashlib.shake_256(f"kladno-mutants:{seed}".encode()).digest(1 << 20)
    with tempfile.NamedTemporaryFile() as source:
        source.write(stream)
        source.flush()
        result = subprocess.run(["shuf", f"--random-source={source.name}"], check=True,
                                input="\n".join(keys) + "\n", capture_output=True, text=True)
    return result.stdout.split()


def pick_fault(line, seed):
    chooser = random.Random(f"{seed}:{line['file']}:{line['line']}")
    operator = chooser.choice(sorted(line["faults"]))
    start, end, replacement = chooser.choice(line["faults"][operator])
    text = line["text"]
    new = text[:start] + replacement + text[end:]
    return text.strip(), new.strip()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", required=True, help="seed of the shuf random source")
    parser.add_argument("--count", type=int, default=30, help="rows to add")
    parser.add_argument("--control", type=int, help="control rows among them (default half)")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--list", action="store_true", help="print the candidate lines only")
    parser.add_argument("--added-since", metavar="REV",
                        help="draw only from lines added to rtl/ since this commit")
    args = parser.parse_args()

    lines = collect()
    if args.added_since:
        added = added_lines(args.added_since)
        lines = [line for line in lines if (line["file"], line["line"]) in added]
    if args.list:
        for line in lines:
            print(f"{line['file']}:{line['line']}\t{line['kind']}\t{line['text'].strip()}")
        per_unit = Counter((line["unit"], line["kind"]) for line in lines)
        for unit in sorted({u for u, _ in per_unit}):
            print(f"# {unit}: {per_unit[unit, 'control']} control, {per_unit[unit, 'data']} data")
        return 0

    # later draws skip the lines already in the table and continue its ids
    rows, errors = read_table(args.table) if args.table.exists() else ([], [])
    if errors:
        print("\n".join(errors), file=sys.stderr)
        return 1
    taken = {(row["file"], row["line"]) for row in rows}
    lines = [line for line in lines if (line["file"], line["line"]) not in taken]
    numbers = [int(row["id"][1:]) for row in rows if row["id"][1:].isdigit()]
    next_id = max(numbers, default=0) + 1

    control = args.count // 2 if args.control is None else args.control
    wanted = {"control": control, "data": args.count - control}
    quota = {}
    for kind, total in wanted.items():
        counts = Counter(line["unit"] for line in lines if line["kind"] == kind)
        if total > sum(counts.values()):
            print(f"only {sum(counts.values())} {kind} lines left, {total} wanted",
                  file=sys.stderr)
            return 1
        if total:
            quota.update({(unit, kind): n for unit, n in shares(counts, total).items()})

    by_key = {f"{line['file']}:{line['line']}": line for line in lines}
    drawn = []
    for key in shuffle(sorted(by_key), args.seed):
        line = by_key[key]
        if quota.get((line["unit"], line["kind"]), 0) > 0:
            quota[line["unit"], line["kind"]] -= 1
            drawn.append(line)

    new_rows = []
    for number, line in enumerate(sorted(drawn, key=lambda x: (x["file"], x["line"])), next_id):
        old, new = pick_fault(line, args.seed)
        new_rows.append({"id": f"M{number:02d}", "file": line["file"], "line": line["line"],
                         "kind": line["kind"], "old": old, "new": new, "test": "",
                         "status": "drawn"})
    append_rows(args.table, new_rows, f"draw --seed {args.seed} --count {args.count} "
                f"--control {control}: {len(new_rows)} rows")

    summary = defaultdict(Counter)
    for row in new_rows:
        summary[unit_of(row["file"], unit_stems())][row["kind"]] += 1
    for unit in sorted(summary):
        print(f"{unit:12} {summary[unit]['control']:3} control {summary[unit]['data']:3} data")
    print(f"added {len(new_rows)} rows to {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
