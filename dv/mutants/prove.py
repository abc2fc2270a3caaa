"""Equivalence proof of a surviving mutant with eqy.

The mutated file is compared with the original as its own top module. Every
other RTL module and the SRAM macro models are read as black boxes on both
sides, so the proof covers exactly the logic of the changed module. Each
partition is tried with Yosys' SAT induction first and SymbiYosys second.
Wires named in the mutant's row of equivalent.tsv are left unmatched, for a
fault that changes an internal wire which no register or output reads.
"""

import subprocess

from table import ROOT

DEPTH = 10
JOBS = 4


def proof_config(row, gate_file, unmatched=()):
    rtl = ROOT / "rtl"
    top = gate_file.stem
    includes = f"-I{rtl} -I{rtl / 'common'}"
    others = [p for p in sorted(rtl.glob("*.v")) + sorted((rtl / "common").glob("*.v"))
              if p.name != gate_file.name]
    boxes = " ".join(str(p) for p in others + sorted((rtl / "models").glob("*.v")))
    side = "read_verilog -sv {includes} {source}\nread_verilog -sv -lib {includes} {boxes}\n" \
           "prep -top {top}\n"
    return (f"[gold]\n{side.format(includes=includes, source=ROOT / row['file'], boxes=boxes, top=top)}\n"
            f"[gate]\n{side.format(includes=includes, source=gate_file, boxes=boxes, top=top)}\n"
            + "".join(f"[match {top}]\ngold-nomatch {wire}\ngate-nomatch {wire}\n\n"
                      for wire in unmatched)
            + f"[strategy sat]\nuse sat\ndepth {DEPTH}\n\n"
            f"[strategy sby]\nuse sby\ndepth {DEPTH}\nengine smtbmc yices\n")


def prove(row, folder, timeout, unmatched=()):
    """Prove the mutant in folder/rtl equal to the original: (proved, note)."""
    gate_file = folder / row["file"]
    work = folder / "eqy"
    work.mkdir(parents=True, exist_ok=True)
    config = work / "mutant.eqy"
    config.write_text(proof_config(row, gate_file, unmatched))
    with open(work / "eqy.log", "w") as log:
        try:
            status = subprocess.run(["eqy", "-f", "-j", str(JOBS), config.name], cwd=work, stdout=log,
                                    stderr=subprocess.STDOUT, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return False, f"equivalence not decided in {timeout} s"
    where = (work / "eqy.log").relative_to(ROOT)
    if status != 0:
        return False, f"equivalence not proved (exit {status}), see {where}"
    return True, f"proved equal to the original by eqy, see {where}"
