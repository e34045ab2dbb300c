#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the design with eqy: prove_equivalent.py ID MODULE."""
import os
import subprocess
import sys

from run_mutants import apply_mutant, load

PACKAGES = ["rtl/pkg/asw_pkg.sv", "rtl/pkg/asw_axi_pkg.sv", "rtl/pkg/asw_seg_pkg.sv"]


def main():
    ident, module = sys.argv[1], sys.argv[2]
    root = os.getcwd()
    row = next(r for r in load("dv/mutants/mutants.tsv") if r["id"] == ident)
    work = os.path.join(root, "build", "equivalence", ident)
    os.makedirs(work, exist_ok=True)
    with open(row["path"]) as handle:
        source = handle.read().split("\n")
    mutated = list(source)
    if not apply_mutant(mutated, row):
        sys.exit(f"{ident}: line gone")
    unit_packages = sorted(os.path.join(os.path.dirname(row["path"]), name)
                           for name in os.listdir(os.path.dirname(row["path"])) if name.endswith("_pkg.sv"))
    sections = []
    for side, lines in (("gold", source), ("gate", mutated)):
        path = os.path.join(work, f"{side}.sv")
        with open(path, "w") as handle:
            handle.write("\n".join(lines))
        files = " ".join(os.path.join(root, f) for f in PACKAGES + unit_packages) + " " + path
        sections.append(f"[{side}]\nread_slang --top {module} {files}\nprep -top {module}\n")
    config = os.path.join(work, "proof.eqy")
    with open(config, "w") as handle:
        handle.write("\n".join(sections) + "\n[strategy sby]\nuse sby\ndepth 2\nengine smtbmc yices\n")
    result = subprocess.run(["eqy", "-f", "-j", str(os.cpu_count() or 2), "-d",
                             os.path.join(work, "run"), config], capture_output=True, text=True)
    print(result.stdout.strip().splitlines()[-1] if result.stdout.strip() else result.stderr)
    sys.exit(result.returncode)


if __name__ == "__main__":
    main()
