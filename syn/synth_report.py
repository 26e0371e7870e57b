#!/usr/bin/env python3
import re
import sys
from pathlib import Path

MACRO_LIMIT_BITS = 4096
PATH_ROWS = 20
PE_TOPS = ["ozp_pka", "ozp_mont_array"]
SECTIONS = ["CELLS", "MACROS", "PE", "UNITS", "PATHS", "DETAIL", "END"]


def fail(message):
    print(f"synth: {message}", file=sys.stderr)
    sys.exit(1)


def read_sections(log):
    sections = {}
    current = None
    for line in log.read_text().splitlines():
        marker = re.fullmatch(r"== (\w+)", line)
        if marker:
            current = marker.group(1)
            sections[current] = []
        elif current:
            sections[current].append(line)
    missing = [name for name in SECTIONS if name not in sections]
    if missing:
        fail(f"{log}: missing sections {' '.join(missing)}")
    return sections


def parse(lines, pattern, section):
    rows = []
    for line in lines:
        match = re.fullmatch(pattern, line)
        if not match:
            fail(f"unparsed line in {section}: {line}")
        rows.append(match.groups())
    if not rows:
        fail(f"empty section {section}")
    return rows


def parse_optional(lines, pattern, section):
    # A unit top without macros or processing elements has an empty section.
    rows = []
    for line in lines:
        match = re.fullmatch(pattern, line)
        if not match:
            fail(f"unparsed line in {section}: {line}")
        rows.append(match.groups())
    return rows


def bus_name(pin):
    return re.sub(r"\[\d+\]", "[*]", re.sub(r"_\d+_", "_*_", pin))


def main():
    out = Path(sys.argv[1])

    # SYNTHESIS
    stat = (out / "stat.txt").read_text()
    area = re.search(r"Chip area for top module '\S+': ([\d.]+)", stat)
    area = area or re.search(r"Chip area for module '\S+': ([\d.]+)", stat)
    if not area:
        fail("stat.txt has no chip area")
    memories = []
    for line in (out / "memories.txt").read_text().splitlines():
        module, name, depth, width, bits = line.split()
        if int(bits) > MACRO_LIMIT_BITS:
            memories.append((module, name, int(depth), int(width), int(bits)))

    # TIMING
    sections = read_sections(out / "sta.log")
    cells = parse(sections["CELLS"], r"cells (\S+) (\d+) (\d+)", "CELLS")
    macros = parse_optional(sections["MACROS"], r"macro (\S+) (\d+)", "MACROS")
    pes = parse_optional(sections["PE"], r"pe (\S+) (\d+)", "PE")
    units = {}
    internal = {}
    for line in sections["UNITS"]:
        match = re.fullmatch(r"unit (\S+) (\d+) (\d+) (-?[\d.]+) (\S+) (\S+)", line)
        inner = re.fullmatch(r"internal (\S+) (-?[\d.]+) (\S+) (\S+)", line)
        if match:
            units[match.group(1)] = match.groups()[1:]
        elif inner:
            internal[inner.group(1)] = float(inner.group(2))
        else:
            fail(f"unparsed line in UNITS: {line}")
    if not units:
        fail("empty section UNITS")
    paths = parse(sections["PATHS"], r"path (-?[\d.]+) (\S+) (\S+)", "PATHS")
    wns = re.search(r"^worst slack max (-?[\d.]+)", "\n".join(sections["DETAIL"]), re.M)
    if not wns:
        fail("sta.log has no worst slack")

    # TABLES
    total_cells = sum(int(count) for _, count, _ in cells)
    print(f"cells {total_cells}, area {float(area.group(1)):.0f} um2, "
          f"worst slack {float(wns.group(1)):.1f} ps")
    macro_total = sum(int(count) for _, count in macros)
    print(f"macros {macro_total}: "
          + (", ".join(f"{count} {ref}" for ref, count in macros) or "none"))
    if pes:
        counts = sorted(int(count) for _, count in pes)
        spread = f"{counts[0]}" if counts[0] == counts[-1] else f"{counts[0]} to {counts[-1]}"
        print(f"processing elements {len(pes)}, cells per element {spread}")
    elif out.name in PE_TOPS:
        fail(f"{out.name} has no processing element in the PE section")
    print()
    print(f"{'unit':28} {'cells':>8} {'flops':>7} {'ends':>7} {'failing':>7} "
          f"{'slack':>8} {'reg-reg':>8}")
    cell_units = {unit for unit, _, _ in cells}
    rows = cells + [(unit, "0", "0") for unit in units if unit not in cell_units]
    for unit, count, flops in rows:
        ends, failing, slack = units.get(unit, ("0", "0", ""))[:3]
        reg_slack = f"{internal[unit]:.1f}" if unit in internal else ""
        print(f"{unit:28} {count:>8} {flops:>7} {ends:>7} {failing:>7} "
              f"{slack:>8} {reg_slack:>8}")
    print()
    print("worst path per unit")
    for unit, (_, _, slack, start, end) in units.items():
        print(f"  {unit}: {slack} ps from {start} to {end}")
    print()
    # Bits of one bus and copies of one tile are shown as one row.
    groups = {}
    for slack, start, end in paths:
        key = (bus_name(start), bus_name(end))
        worst, count = groups.get(key, (slack, 0))
        groups[key] = (worst, count + 1)
    print(f"worst {len(paths)} endpoints by bus")
    for (start, end), (slack, count) in list(groups.items())[:PATH_ROWS]:
        print(f"  {slack} ps ({count}) from {start} to {end}")
    print()
    print(f"memories over {MACRO_LIMIT_BITS} bits left as flops")
    for module, name, depth, width, bits in memories:
        print(f"  {module} {name} {depth} x {width} ({bits} bits)")
    if not memories:
        print("  none")

    if memories:
        fail(f"{len(memories)} memories over {MACRO_LIMIT_BITS} bits left as flops")
    if float(wns.group(1)) < 0:
        fail("setup slack is negative at the slow corner")


if __name__ == "__main__":
    main()
