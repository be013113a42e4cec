#!/usr/bin/env python3
# =============================================================================
# synth_report.py : area, flop and SRAM figures against the limits
# =============================================================================

import gzip
import json
import os
import re
import sys

SRAM_LIMIT_BITS = 704 * 1024
CELL_LIMIT_UM2 = 40000.0
UNITS = ['job', 'rd', 'wr', 'ct', 'fft', 'nci', 'cfe', 'cm', 'thr', 'pk', 'det', 'ang', 'dar']
UNIT_LIMIT_UM2 = {'eu_cm': 1300.0, 'eu_dar': 700.0}

CELL_RE = re.compile(r'^\s*cell\s*\(\s*"?([\w$]+)"?\s*\)')
AREA_RE = re.compile(r'^\s*area\s*:\s*([0-9.eE+-]+)')
STATE_RE = re.compile(r'^\s*(ff|latch)\s*\(')
MACRO_RE = re.compile(r'^fake\w*_(\d+)x(\d+)$')
BUFFER_RE = re.compile(r'^BUFx')


def read_liberty(paths):
    area = {}
    sequential = set()
    for path in paths:
        opener = gzip.open if path.endswith('.gz') else open
        cell = None
        with opener(path, 'rt') as text:
            for line in text:
                match = CELL_RE.match(line)
                if match:
                    cell = match.group(1)
                    continue
                match = AREA_RE.match(line)
                if match and cell and cell not in area:
                    area[cell] = float(match.group(1))
                    continue
                if cell and STATE_RE.match(line):
                    sequential.add(cell)
    return area, sequential


def main():
    stat_path, report_path = sys.argv[1], sys.argv[2]
    whole = os.environ.get('EU_SYNTH_TOP', 'eu_top') == 'eu_top'
    area, sequential = read_liberty(sys.argv[3:])
    with open(stat_path) as text:
        modules = json.load(text)['modules']

    # Per-module totals
    rows = []
    macros = {}
    unknown = set()
    submodules = {name.lstrip('\\') for name in modules}
    for name, module in modules.items():
        name = name.lstrip('\\')
        cell_area = 0.0
        flops = 0
        buffers = 0
        for cell, count in module.get('num_cells_by_type', {}).items():
            cell = cell.lstrip('\\')
            shape = MACRO_RE.match(cell)
            if shape:
                macros[cell] = macros.get(cell, 0) + count
            elif cell in area:
                cell_area += area[cell] * count
                flops += count if cell in sequential else 0
                buffers += count if BUFFER_RE.match(cell) else 0
            elif cell not in submodules:
                unknown.add(cell)
        unit = 'eu_top (glue)' if name == 'eu_top' else name.split('$')[0]
        rows.append((unit, cell_area, flops, buffers))

    total_area = sum(row[1] for row in rows)
    total_flops = sum(row[2] for row in rows)
    total_buffers = sum(row[3] for row in rows)
    sram_bits = 0
    for cell, count in macros.items():
        words, bits = (int(x) for x in MACRO_RE.match(cell).groups())
        sram_bits += words * bits * count

    # Report
    lines = ['Standard cells by unit (slow corner RVT, um2)', '']
    lines.append(f'{"Unit":<16}{"Area":>12}{"Flops":>10}{"Buffers":>10}')
    for unit, cell_area, flops, buffers in sorted(rows, key=lambda row: -row[1]):
        lines.append(f'{unit:<16}{cell_area:>12.1f}{flops:>10}{buffers:>10}')
    lines.append(f'{"Total":<16}{total_area:>12.1f}{total_flops:>10}{total_buffers:>10}')
    lines += ['', 'SRAM macros', '']
    lines.append(f'{"Macro":<22}{"Count":>7}{"kbit":>10}')
    for cell, count in sorted(macros.items()):
        words, bits = (int(x) for x in MACRO_RE.match(cell).groups())
        lines.append(f'{cell:<22}{count:>7}{words * bits * count / 1024:>10.1f}')
    lines.append(f'{"Total":<22}{sum(macros.values()):>7}{sram_bits / 1024:>10.1f}')
    lines.append('')

    failures = []
    if unknown:
        failures.append('cells without Liberty area: ' + ' '.join(sorted(unknown)))
    missing = [f'eu_{unit}' for unit in UNITS if f'eu_{unit}' not in {row[0] for row in rows}]
    if missing and whole:
        failures.append('no statistics for ' + ' '.join(missing))
    if not macros and whole:
        failures.append('no SRAM macros in the netlist')
    if total_area > CELL_LIMIT_UM2 and whole:
        failures.append(f'standard-cell area {total_area:.1f} um2 exceeds the limit of {CELL_LIMIT_UM2:.0f} um2')
    for unit, limit in UNIT_LIMIT_UM2.items():
        unit_area = sum(row[1] for row in rows if row[0] == unit)
        if unit_area > limit and whole:
            failures.append(f'{unit} area {unit_area:.1f} um2 exceeds its limit of {limit:.0f} um2')
    if sram_bits > SRAM_LIMIT_BITS and whole:
        failures.append(f'SRAM {sram_bits / 1024:.1f} kbit exceeds the limit of {SRAM_LIMIT_BITS // 1024} kbit')
    lines.append(f'Standard-cell area {total_area:.1f} um2, limit {CELL_LIMIT_UM2:.0f} um2')
    lines.append(f'SRAM {sram_bits / 1024:.1f} kbit, limit {SRAM_LIMIT_BITS // 1024} kbit')
    lines += [f'FAIL: {text}' for text in failures]
    lines.append('PASS' if not failures else 'FAIL')

    with open(report_path, 'w') as text:
        text.write('\n'.join(lines) + '\n')
    print('\n'.join(lines))
    return 1 if failures else 0


if __name__ == '__main__':
    sys.exit(main())
