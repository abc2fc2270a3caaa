"""Mutant table and waiver files, shared by draw.py and run.py."""

from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.tsv"
EQUIVALENT = ROOT / "dv" / "mutants" / "equivalent.tsv"

COLUMNS = ["id", "file", "line", "kind", "old", "new", "test", "status"]
KINDS = ("control", "data")
STATUSES = ("drawn", "ci")
MAX_WAIVERS = 2

HEADER = """\
# Mutants: deliberate test bugs. Each row is a one-line fault in the RTL that
# dv/mutants/run.py applies to a copy under build/mutants/<id>/ and runs against
# the named test. The RTL in rtl/ never contains them.
#
# Rows are only added, by dv/mutants/draw.py. A row is removed only when its
# mutant does not build or its line is gone. Status "drawn" means the unit is
# not in CI yet, "ci" means a survivor fails the run unless waived.
"""


def unit_of(name, stems):
    """Unit of rtl/kl_<unit>_<part>.v: the shortest stem that prefixes it."""
    stem = Path(name).stem
    owners = [s for s in stems if stem == s or stem.startswith(s + "_")]
    return min(owners, key=len, default=stem)[len("kl_"):]


def unit_stems():
    return sorted(p.stem for p in (ROOT / "rtl").glob("kl_*.v") if p.stem != "kl_top")


def read_table(path):
    rows = []
    errors = []
    if not path.is_file():
        return rows, [f"no table {path}"]
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        cells = text.split("\t")
        if cells == COLUMNS:
            continue
        if len(cells) != len(COLUMNS):
            errors.append(f"{path.name}:{number}: {len(cells)} columns, expected {len(COLUMNS)}")
            continue
        row = dict(zip(COLUMNS, cells))
        where = f"{path.name}:{number}"
        if not row["line"].isdigit():
            errors.append(f"{where}: line '{row['line']}' is not a number")
        elif row["kind"] not in KINDS:
            errors.append(f"{where}: kind '{row['kind']}' is not one of {KINDS}")
        elif row["status"] not in STATUSES:
            errors.append(f"{where}: status '{row['status']}' is not one of {STATUSES}")
        elif row["old"] == row["new"]:
            errors.append(f"{where}: old and new text are the same")
        else:
            row["line"] = int(row["line"])
            rows.append(row)
    ids = [r["id"] for r in rows]
    errors += [f"{path.name}: id {i} appears more than once" for i in sorted(set(ids))
               if ids.count(i) > 1]
    return rows, errors


def append_rows(path, rows, note):
    """Add rows at the end, writing the header first for a new table."""
    new = not path.exists()
    path.parent.mkdir(parents=True, exist_ok=True)
    with open(path, "a") as table:
        if new:
            table.write(HEADER + "\n" + "\t".join(COLUMNS) + "\n")
        table.write(f"# {note}\n")
        for row in rows:
            table.write("\t".join(str(row[c]) for c in COLUMNS) + "\n")


def read_waivers(path, ids):
    waivers = {}
    errors = []
    if not path.exists():
        return waivers, errors
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        name, _, reason = text.partition("\t")
        reason, _, wires = reason.partition("\t")
        if not reason.strip():
            errors.append(f"{path.name}:{number}: waiver of {name} has no reason")
        elif name not in ids:
            errors.append(f"{path.name}:{number}: no mutant {name} in the table")
        else:
            waivers[name] = reason.strip()
    if len(waivers) > MAX_WAIVERS:
        errors.append(f"{path.name}: {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
    return waivers, errors


def read_equivalent(path, ids):
    """Survivors to be proved equivalent: the mutant id, a tab, and why, then
    optionally a tab and the internal wires that the proof leaves unmatched."""
    rows = {}
    errors = []
    if not path.exists():
        return rows, errors
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        name, _, reason = text.partition("\t")
        reason, _, wires = reason.partition("\t")
        if not reason.strip():
            errors.append(f"{path.name}:{number}: {name} has no reason")
        elif name not in ids:
            errors.append(f"{path.name}:{number}: no mutant {name} in the table")
        else:
            rows[name] = wires.split()
    return rows, errors
