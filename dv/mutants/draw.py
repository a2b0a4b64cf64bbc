#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table (deliberate test bugs)."""
import argparse
import hashlib
import pathlib
import re
import subprocess
import sys

# the shared modules are drawn here only, and their rows run the scan detector's scenarios
UNITS = {
    "rtl/shm_key.sv": "top:all",
    "rtl/shm_hash.sv": "top:all",
    "rtl/shm_ram_1r1w.sv": "unit:ram",
    "rtl/shm_ram_1rw.sv": "unit:ram",
    "rtl/shm_rf_1r1w.sv": "unit:ram",
    "rtl/shm_fifo.sv": "top:all",
    "rtl/shm_remainder.sv": "top:all",
    "rtl/shm_sketch.sv": "unit:sketch",
    "rtl/shm_bl.sv": "unit:bl",
    "rtl/shm_time_base.sv": "top:all",
    "rtl/shm_scan_sched.sv": "top:all",
    "rtl/shm_sweep.sv": "top:all",
    "rtl/shm_age.sv": "top:all",
    "rtl/shm_axil_slave.sv": "top:all",
    "rtl/shm_bank_commit.sv": "top:all",
    "rtl/shm_cfg_bus.sv": "top:all",
    "rtl/shm_cfg.sv": "top:all",
    "rtl/shm_evt.sv": "top:all",
    "rtl/shm_verdict_out.sv": "top:all",
    "rtl/shm_top.sv": "top:all",
}

VOL_UNITS = {
    "rtl/shm_vol_key.sv": "top:vol",
    "rtl/shm_vol_hash.sv": "top:vol",
    "rtl/shm_vol_cost.sv": "top:vol",
    "rtl/shm_vol_cms.sv": "unit:vol_cms",
    "rtl/shm_vol_pol.sv": "unit:vol_pol",
    "rtl/shm_vol_pol_decide.sv": "unit:vol_pol",
    "rtl/shm_vol_age.sv": "top:vol",
    "rtl/shm_vol_cfg.sv": "top:vol",
    "rtl/shm_vol_cfg_regs.sv": "top:vol",
    "rtl/shm_vol_top.sv": "top:vol",
}

# the package holds types and constants only, so it is not drawn. every proxy row runs the top-level
# scenarios, because they kill each row in seconds where a build of the flow table's unit testbench
# takes minutes.
SYN_UNITS = {
    "rtl/shm_syn_cfg.sv": "top:syn",
    "rtl/shm_syn_cfg_regs.sv": "top:syn",
    "rtl/shm_syn_class.sv": "top:syn",
    "rtl/shm_syn_sip_rounds.sv": "top:syn",
    "rtl/shm_syn_sip.sv": "top:syn",
    "rtl/shm_syn_decide.sv": "top:syn",
    "rtl/shm_syn_flow_commit.sv": "top:syn",
    "rtl/shm_syn_flow_table.sv": "top:syn",
    "rtl/shm_syn_flow_pipe.sv": "top:syn",
    "rtl/shm_syn_flow.sv": "top:syn",
    "rtl/shm_syn_age.sv": "top:syn",
    "rtl/shm_syn_top.sv": "top:syn",
}

# units, table, default seed and row prefix of each block
BLOCKS = {
    "scan": (UNITS, "dv/mutants/mutants.tsv", "shamisen", "M"),
    "meter": (VOL_UNITS, "dv/vol/mutants.tsv", "shamisen-meter", "V"),
    "syn": (SYN_UNITS, "dv/syn/mutants.tsv", "shamisen-syn", "S"),
}

# fixed operator list, tried in this order on the drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r">=", ">"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![+])\+(?![+:=])", "-"),
    (r"!(?!=)", ""),
    (r"(?<![&])&(?![&])", "|"),
]

CONTROL = re.compile(
    r"valid|ready|_en\b|enable|state|pending|busy|hold|done|take|inject|tick|stall|push|pop|"
    r"full|empty|req|hit|live|fresh|cross|listed|overdue|due|gap|commit|flip|accept|wr_|rd_")
# a data-only draw also passes over lines that read as decisions by these words, because the
# keyword rule above calls many reset branches, error flags and write strobes data
DECISION = re.compile(
    r"^\s*if\b|i_rst_n|error|write|read|kind|\bop\b|lookup|way\b|ways|retry|inflight|target|insert|"
    r"store|release|retire|clear|current|space|\bcan_|overflow_rec|_inc\b|_old\b|window_end|init|jump|"
    r"sel|step|_ce\b|\bcounted\b|admit|held|reported|carried|hop|same_set|reach|zero|ptr|timer|"
    r"\bcount_nxt\b|begin\s*:|^\s*[\w.]+\s*[=:]\s*1'b[01]\s*[;,]")
SKIP = re.compile(r"^\s*(//|`|localparam|parameter|input|output|logic|typedef|import|module|end|"
                  r"assert|assume|cover|\.|\)|\(|function|return|for\b)")


def candidates(path):
    lines = pathlib.Path(path).read_text().splitlines()
    stop = next((i for i, l in enumerate(lines) if l.startswith("`ifndef SYNTHESIS")), len(lines))
    out = []
    for number, text in enumerate(lines[:stop], start=1):
        code = text.split("//")[0]
        if not code.strip() or SKIP.match(code) or "<=" in code and "assign" not in code and \
                not re.search(r"<=.*(==|!=|&&|\|\||\+|!)", code):
            continue
        for pattern, replacement in OPERATORS:
            if re.search(pattern, code):
                new = re.sub(pattern, replacement, code, count=1) + text[len(code):]
                out.append((path, number, text, new, bool(CONTROL.search(code))))
                break
    return out


# the proxy's draw also passes over declarations and lines that name only parameters and loop
# indices, because their faults change no logic or stop the build at elaboration
DECLARATION = re.compile(r"^\s*\w+(::\w+)?\s*(\[[^\]]*\]\s*)*\w+\s*(\[[^\]]*\]\s*)*;\s*$")
KEYWORDS = {"if", "else", "begin", "end", "return", "assign"}


def elaborated(code):
    if DECLARATION.match(code):
        return True
    code = re.sub(r"\d*'[sS]?[bdhoBDHO]\w+|begin\s*:\s*\w+", " ", code)
    names = [name for name in re.findall(r"[A-Za-z_]\w*", code) if name not in KEYWORDS and len(name) > 1]
    return all(name.isupper() for name in names)


def logic_lines(path):
    lines = pathlib.Path(path).read_text().splitlines()
    stop = next((i for i, l in enumerate(lines) if l.startswith("`ifndef SYNTHESIS")), len(lines))
    return sum(1 for line in lines[:stop] if line.strip() and not line.strip().startswith("//"))


# largest remainder over the units by size. a unit with fewer lines than its quota keeps them all,
# and the rest is shared again over the other units.
def apportion(count, sizes, room):
    kept = {}
    while True:
        free = [unit for unit in sizes if unit not in kept]
        left = count - sum(kept.values())
        weight = sum(sizes[unit] for unit in free)
        quota = {unit: left * sizes[unit] / weight for unit in free}
        short = [unit for unit in free if room[unit] < quota[unit]]
        if not short:
            break
        kept.update({unit: room[unit] for unit in short})
    share = {unit: int(quota[unit]) for unit in free}
    ranked = sorted(free, key=lambda unit: share[unit] - quota[unit])
    for unit in ranked[:left - sum(share.values())]:
        share[unit] += 1
    return {**share, **kept}


def shuf(items, count, seed):
    source = pathlib.Path("/tmp/shm_mutant_random")
    source.write_bytes(b"".join(hashlib.sha256(f"{seed}:{i}".encode()).digest() for i in range(4096)))
    text = "\n".join(str(i) for i in range(len(items)))
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input=text, capture_output=True, text=True, check=True)
    return [items[int(i)] for i in result.stdout.split()]


def drawn_lines(table):
    lines = [line for line in table.read_text().splitlines() if line.strip() and not line.startswith("#")]
    rows = [line.split("\t") for line in lines[1:]]
    return {(row[1], " ".join(row[5].split())) for row in rows}, max(int(row[0][1:]) for row in rows)


# lines drawn in any table, so that a shared module never carries the same fault twice
def taken_lines():
    taken = set()
    for _, path, _, _ in BLOCKS.values():
        if pathlib.Path(path).exists():
            taken |= drawn_lines(pathlib.Path(path))[0]
    return taken


def write_rows(handle, rows, first, prefix, units):
    for index, (path, number, old, new, is_control) in enumerate(rows, start=first):
        # the class written here is the keyword rule's and is then set by reading the line
        kind = "control" if is_control else "data"
        handle.write(f"{prefix}{index:02d}\t{path}\t{number}\t{kind}\t{units[path]}\t{old.strip()}\t{new.strip()}\n")


# each class is shared over the units by their lines of logic, and each unit's lines are taken in
# the order that shuf gives them. a line that reads as the other class is named in --pass-over and
# the next one is taken.
def syn_pool(units):
    return [c[:4] + (c[4] or bool(DECISION.search(c[2].split("//")[0])),) for unit in units
            for c in candidates(unit) if not elaborated(c[2].split("//")[0])]


def draw_by_size(units, count, seed, passed_over):
    pool = syn_pool(units)
    sizes = {unit: logic_lines(unit) for unit in units}
    rows = []
    for name, is_control, share in (("control", True, count // 2), ("data", False, count - count // 2)):
        lines = {unit: [c for c in pool if c[0] == unit and c[4] == is_control] for unit in units}
        room = {unit: len([c for c in lines[unit] if f"{unit}:{c[1]}" not in passed_over]) for unit in units}
        if sum(room.values()) < share:
            sys.exit(f"only {sum(room.values())} {name} lines to draw from")
        for unit, quota in apportion(share, sizes, room).items():
            order = shuf(lines[unit], len(lines[unit]), f"{seed}:{name}:{unit}") if quota else []
            rows += [c for c in order if f"{unit}:{c[1]}" not in passed_over][:quota]
    return sorted(rows, key=lambda c: (not c[4], list(units).index(c[0]), c[1]))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--block", choices=sorted(BLOCKS), default="scan")
    parser.add_argument("--seed")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--table")
    parser.add_argument("--add", action="store_true", help="append a later draw to the table")
    parser.add_argument("--control-only", action="store_true")
    parser.add_argument("--data-only", action="store_true")
    parser.add_argument("--files", nargs="*", help="draw from these units only")
    parser.add_argument("--pass-over", nargs="*", default=[], metavar="FILE:LINE",
                        help="lines that read as the other class, left out of the proxy's draws")
    args = parser.parse_args()
    units, table_path, seed, prefix = BLOCKS[args.block]
    seed = args.seed or seed

    if args.files and not set(args.files) <= set(units):
        sys.exit(f"not a unit of the {args.block} block: {' '.join(sorted(set(args.files) - set(units)))}")
    pool = [c for unit in args.files or units for c in candidates(unit)]
    if args.block == "syn":
        pool = [c for c in syn_pool(args.files or units) if f"{c[0]}:{c[1]}" not in args.pass_over]
    table = pathlib.Path(args.table or table_path)

    # a later draw adds rows on lines not drawn before and never rewrites the table
    if args.add:
        if not table.exists():
            sys.exit(f"{table} is missing")
        last = drawn_lines(table)[1]
        taken = taken_lines()
        pool = [c for c in pool if (c[0], " ".join(c[2].split())) not in taken]
        if args.control_only:
            pool = [c for c in pool if c[4]]
        if args.data_only:
            pool = [c for c in pool if not c[4] and not DECISION.search(c[2].split("//")[0])]
        if len(pool) < args.count:
            sys.exit(f"only {len(pool)} lines left to draw from")
        rows = shuf(pool, args.count, seed + ":added")
        with table.open("a") as handle:
            write_rows(handle, rows, last + 1, prefix, units)
        print(f"added {len(rows)} faults to {table}")
        return

    if table.exists():
        sys.exit(f"{table} exists: a draw is made once, later draws only add rows")
    if args.block == "syn":
        rows = draw_by_size(args.files or units, args.count, seed, set(args.pass_over))
        with table.open("w") as handle:
            handle.write(f"# deliberate test bugs, each applied to a copy of rtl/ and never to the product. drawn by "
                         f"draw.py --block syn --seed {seed}: {args.count // 2} control lines (keyword or decision "
                         f"words) and {args.count - args.count // 2} data lines (neither), each class shared over "
                         f"the units by their lines of logic (largest remainder) and taken in the order of shuf, "
                         f"passing over lines that read as the other class: "
                         f"{' '.join(sorted(args.pass_over)) or 'none'}\n")
            handle.write("id\tfile\tline\tclass\ttest\told\tnew\n")
            write_rows(handle, rows, 1, prefix, units)
        print(f"drew {len(rows)} faults into {table}")
        return

    control = shuf([c for c in pool if c[4]], args.count // 2, seed + ":control")
    data = shuf([c for c in pool if not c[4]], args.count - args.count // 2, seed + ":data")
    with table.open("w") as handle:
        handle.write("# deliberate test bugs: each row is applied to a copy of rtl/ and must be caught\n")
        handle.write("id\tfile\tline\tclass\ttest\told\tnew\n")
        write_rows(handle, control + data, 1, prefix, units)
    print(f"drew {len(control) + len(data)} faults into {table}")


if __name__ == "__main__":
    main()
