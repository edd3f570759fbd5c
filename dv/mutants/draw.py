#!/usr/bin/env python3
"""Draw one-line RTL faults with shuf and append them to the mutant table."""

import argparse
import hashlib
import pathlib
import re
import subprocess

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
HEADER = "id\tunit\tclass\tfile\tline\told\tnew\ttests\n"

# unit: (class, file prefixes, test list that must catch the fault)
UNITS = {
    "seq": ("control", ["rtl/pls_seq"], "dv/unit/seq/tests.list"),
    "job_tracker": ("control", ["rtl/pls_job_tracker"], "dv/unit/job_tracker/tests.list"),
    "regs": ("control", ["rtl/pls_regs"], "dv/unit/regs/tests.list"),
    "dispatch": ("control", ["rtl/pls_dispatch"], "dv/unit/dispatch/tests.list"),
    "core": ("datapath", ["rtl/pls_core"], "dv/core/tests.list:core_(hard|stop|corner|reset)_z64"),
    "ingest": ("datapath", ["rtl/pls_ingest", "rtl/pls_synd_acc", "rtl/pls_crc32c"],
               "dv/unit/ingest/tests.list"),
    "release": ("datapath", ["rtl/pls_release"], "dv/unit/release/tests.list"),
    "cw_buffer": ("datapath", ["rtl/pls_cw_buffer"], "dv/unit/cw_buffer/tests.list"),
    "rebuild": ("control", ["rtl/pls_rebuild"], "dv/unit/rebuild/tests.list"),
    "stats": ("control", ["rtl/pls_stats"], "dv/unit/stats/tests.list"),
    "soft": ("datapath", ["rtl/pls_soft_"], "dv/unit/ingest/tests.list"),
    "encoder": ("datapath", ["rtl/pls_encoder"], "dv/unit/encoder/tests.list"),
    "bf_control": ("control", ["rtl/pls_bf_ctrl", "rtl/pls_bf_engine"], "dv/unit/bf/tests.list"),
    "bf_datapath": ("datapath", ["rtl/pls_bf_flip", "rtl/pls_bf_synd", "rtl/pls_bf_store"],
                    "dv/unit/bf/tests.list"),
}

# The fixed list of operators, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=-])>(?![>=])", ">="),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"\+ 1\b", "- 1"),
    (r"- 1\b", "+ 1"),
    (r"(?<![&|])&(?![&])", "|"),
    (r"\^", "&"),
    (r"!(?!=)", ""),
    (r"~", ""),
]

SKIP = re.compile(r"^\s*(//|input|output|inout|wire|reg|localparam|parameter|module|endmodule|"
                  r"`|genvar|integer|function|endfunction|assert|a_|\.[a-z_]+\()")


def added_lines(base):
    """Lines of rtl/ that git shows as added since the revision base, by file."""
    diff = subprocess.run(["git", "diff", "--unified=0", base, "--", "rtl"], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    added, path = {}, None
    for line in diff.splitlines():
        if line.startswith("+++ "):
            path = line[6:] if line.startswith("+++ b/") else None
        elif line.startswith("@@") and path:
            span = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)
            first, count = int(span.group(1)), int(span.group(2) or 1)
            added.setdefault(path, set()).update(range(first, first + count))
    return added


def candidates(prefixes, only=None):
    lines = []
    for path in sorted(ROOT.glob("rtl/*.v")):
        rel = str(path.relative_to(ROOT))
        if not any(rel.startswith(p) for p in prefixes):
            continue
        waived = False
        for number, text in enumerate(path.read_text().splitlines(), 1):
            code = text.split("//", 1)[0]
            # Sinks of unused signals sit inside lint waivers and drive nothing.
            if "lint_off UNUSED" in text:
                waived = True
            if "lint_on" in text:
                waived = False
            if waived or SKIP.match(code) or not code.strip() or code.strip().startswith("for ("):
                continue
            if only is not None and number not in only.get(rel, ()):
                continue
            if any(re.search(pattern, code) for pattern, _ in OPERATORS):
                lines.append(f"{rel}:{number}")
    return lines


def mutate(text):
    code, sep, comment = text.partition("//")
    for pattern, replacement in OPERATORS:
        if re.search(pattern, code):
            return re.sub(pattern, replacement, code, count=1) + sep + comment
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="pulsatilla")
    parser.add_argument("--since", default=None,
                        help="draw only from lines added since this revision")
    parser.add_argument("--files", nargs="+", default=None,
                        help="draw only from these files of the units")
    options = parser.parse_args()

    rows = TABLE.read_text().splitlines()[1:] if TABLE.exists() else []
    taken = {(r.split("\t")[3], r.split("\t")[4]) for r in rows}
    # Rows leave the table when their lines go, so numbering continues after the highest id.
    next_id = max((int(r.split("\t")[0][1:]) for r in rows), default=0) + 1

    # Half of the faults go to control units and half to datapath units, spread evenly.
    share = {}
    for kind in ("control", "datapath"):
        members = [u for u in options.units if UNITS[u][0] == kind]
        total = options.count // 2 if kind == "control" else options.count - options.count // 2
        for position, unit in enumerate(members):
            share[unit] = total // len(members) + (1 if position < total % len(members) else 0)

    only = added_lines(options.since) if options.since else None
    new_rows = []
    for unit in options.units:
        kind, prefixes, tests = UNITS[unit]
        pool = [c for c in candidates(prefixes, only) if tuple(c.split(":")) not in taken
                and (options.files is None or c.split(":")[0] in options.files)]
        source = ROOT / "build" / "mutants" / f"random_{unit}"
        source.parent.mkdir(parents=True, exist_ok=True)
        block, stream = f"{options.seed}-{unit}".encode(), b""
        while len(stream) < 65536:
            block = hashlib.sha256(block).digest()
            stream += block
        source.write_bytes(stream)
        drawn = subprocess.run(["shuf", "-n", str(share[unit]), f"--random-source={source}"],
                               input="\n".join(pool), capture_output=True, text=True,
                               check=True).stdout.split()
        for place in drawn:
            path, number = place.split(":")
            text = (ROOT / path).read_text().splitlines()[int(number) - 1]
            mutated = mutate(text)
            new_rows.append(f"M{next_id:02d}\t{unit}\t{kind}\t{path}\t{number}\t"
                            f"{text.strip()}\t{mutated.strip()}\t{tests}")
            next_id += 1
    with TABLE.open("a" if rows else "w") as out:
        if not rows:
            out.write(HEADER)
        for row in new_rows:
            out.write(row + "\n")
    print(f"{len(new_rows)} rows added to {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
