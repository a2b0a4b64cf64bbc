#!/usr/bin/env python3
"""Write a block's C register header from the register map table of its interface document."""

import argparse
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
COLUMNS = ("Address", "Name", "Access", "Reset", "Description")
WIDTH = 40
STOP_WORDS = {"of", "and", "for", "in", "is", "to"}
ARTICLES = {"the", "a", "an"}


def fail(message):
    sys.exit(f"gen_regs_h: {message}")


def register_rows(text):
    """Rows of the list-table under the Register map heading, as lists of cell strings."""
    lines = text.splitlines()
    try:
        start = next(i for i in range(len(lines) - 1)
                     if lines[i] == "Register map" and set(lines[i + 1]) == {"-"})
    except StopIteration:
        fail("no Register map section")
    rows = []
    in_table = False
    for line in lines[start + 2:]:
        if line.startswith(".. list-table::") and not in_table:
            in_table = True
            continue
        if line and not line.startswith(" "):
            if in_table:
                break
            continue
        if not in_table or not line.strip() or line.strip().startswith(":"):
            continue
        if line.startswith("   * - "):
            rows.append([line[7:].strip()])
        elif line.startswith("     - "):
            rows[-1].append(line[7:].strip())
        elif line.startswith("       "):
            rows[-1][-1] += " " + line.strip()
        else:
            fail(f"unparsed line in the register map: {line!r}")
    if not rows or rows[0] != list(COLUMNS):
        fail("the register map table does not have the columns " + ", ".join(COLUMNS))
    for row in rows[1:]:
        if len(row) != len(COLUMNS):
            fail(f"row with {len(row)} cells: {row}")
    return [dict(zip(COLUMNS, row)) for row in rows[1:]]


def plain(cell):
    return cell.replace("``", "").strip()


def identifier(words):
    name = re.sub(r"[^A-Za-z0-9]+", "_", words).strip("_").upper()
    if not name or name[0].isdigit():
        fail(f"no identifier in {words!r}")
    return name


def address_term(term):
    """'0x110 + 32s' gives (0x110, 32, 's'), '0x004' gives (0x004, 0, None)."""
    match = re.fullmatch(r"(0x[0-9A-Fa-f]+)(?:\s*\+\s*(\d*)([a-z]))?", term.strip())
    if not match:
        fail(f"unparsed address {term!r}")
    base = int(match.group(1), 16)
    if match.group(3) is None:
        return base, 0, None
    return base, int(match.group(2) or 1), match.group(3)


def offsets(row):
    """(macro name, base, stride, index) for every register that one row names."""
    names = [identifier(name.split()[0]) for name in re.split(r",\s*|\s+to\s+", plain(row["Name"]))
             if name.strip()]
    parts = [address_term(part) for part in row["Address"].split(" to ")]
    base, stride, index = parts[0]
    if len(parts) == 1 and len(names) == 1:
        return [(names[0], base, stride, index)]
    last = parts[-1][0]
    if len(names) == 2 and re.search(r"\s+to\s+", plain(row["Name"])):
        first = re.fullmatch(r"(.*?)(\d+)", names[0])
        final = re.fullmatch(r"(.*?)(\d+)", names[1])
        if not first or not final or first.group(1) != final.group(1):
            fail(f"unparsed register range {row['Name']!r}")
        stem = first.group(1)
        numbers = range(int(first.group(2)), int(final.group(2)) + 1)
        names = [f"{stem}{number}" for number in numbers]
    step = (last - base) // (len(names) - 1)
    if step != 4 or base + step * (len(names) - 1) != last:
        fail(f"registers of {row['Name']!r} are not one word apart")
    return [(name, base + 4 * k, stride, index) for k, name in enumerate(names)]


def field_name(text):
    """A field's name from the words that open its description: 'commit the shadow key' gives
    COMMIT_SHADOW_KEY and 'MSS of cookie index i' gives MSS."""
    words = []
    for word in text.split():
        if word.lower() in ARTICLES:
            continue
        if word.lower() in STOP_WORDS or re.fullmatch(r"0x[0-9A-Fa-f]+|\d+|[a-z]", word):
            break
        words.append(word)
    return identifier(" ".join(words))


def fields(description):
    """(name, high, low, values) for every bracketed field of a description."""
    text = plain(description)
    result = []
    pattern = r"\[(\d+)(?::(\d+))?\]\s+([^,\[(.;]+)(\(([^)]*)\))?"
    for match in re.finditer(pattern, text):
        high = int(match.group(1))
        low = int(match.group(2)) if match.group(2) else high
        name = field_name(match.group(3))
        values = []
        for item in re.split(r"[,;]\s*", match.group(5) or ""):
            value = re.fullmatch(r"(\d+)\s+([A-Za-z][A-Za-z ]*)", item.strip())
            if value and not value.group(2).strip().startswith(("is ", "to ")):
                values.append((identifier(value.group(2)), int(value.group(1))))
        result.append((name, high, low, values))
    return result


def define(name, value):
    return f"#define {name:<{WIDTH}} {value}"


def header(document, prefix, guard):
    rows = register_rows(document.read_text())
    out = [
        "/* generated by scripts/gen_regs_h.py from the register map of "
        f"{document.relative_to(ROOT)}, do not edit */",
        f"#ifndef {guard}",
        f"#define {guard}",
        "",
        "/* register offsets */",
    ]
    counts = []
    field_groups = []
    resets = []
    for row in rows:
        registers = offsets(row)
        for name, base, stride, index in registers:
            if index is None:
                out.append(define(f"{prefix}_REG_{name}", f"0x{base:03X}u"))
            else:
                out.append(define(f"{prefix}_REG_{name}({index})",
                                  f"(0x{base:03X}u + 0x{stride:X}u * ({index}))"))
        count = re.search(r"\b([a-z]) below (\d+)", plain(row["Description"]))
        if count and registers[0][3] == count.group(1):
            counts.append(define(f"{prefix}_{registers[0][0]}_COUNT", f"{count.group(2)}u"))
        reset = plain(row["Reset"])
        writable = plain(row["Access"]) == "RW"
        if writable and len(registers) == 1 and re.fullmatch(r"0x[0-9A-Fa-f]+|\d+", reset):
            value = int(reset, 16) if reset.startswith("0x") else int(reset)
            resets.append(define(f"{prefix}_{registers[0][0]}_RESET", f"0x{value:08X}u"))
        described = fields(row["Description"])
        if described:
            field_groups.append((registers[0][0], described))
    out += [""] + counts if counts else []
    out += ["", "/* reset values */"] + resets
    for register, described in field_groups:
        out += ["", f"/* {register} */"]
        for name, high, low, values in described:
            mask = ((1 << (high - low + 1)) - 1) << low
            out.append(define(f"{prefix}_{register}_{name}_SHIFT", f"{low}u"))
            out.append(define(f"{prefix}_{register}_{name}_MASK", f"0x{mask:08X}u"))
            for value_name, value in values:
                out.append(define(f"{prefix}_{register}_{name}_{value_name}", f"{value}u"))
    out += ["", "#endif", ""]
    return "\n".join(out)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("document", type=pathlib.Path, help="interface document, e.g. doc/syn_interface.rst")
    parser.add_argument("output", type=pathlib.Path, help="C header to write, e.g. sw/shm_syn_regs.h")
    parser.add_argument("--prefix", required=True, help="macro prefix, e.g. SHM_SYN")
    parser.add_argument("--check", action="store_true", help="fail when the output differs instead of writing it")
    args = parser.parse_args()
    document = args.document.resolve()
    guard = identifier(args.output.name)
    text = header(document, args.prefix, guard)
    if args.check:
        if not args.output.exists() or args.output.read_text() != text:
            fail(f"{args.output} is not what {document.name} gives")
        return
    args.output.write_text(text)


if __name__ == "__main__":
    main()
