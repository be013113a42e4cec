#!/usr/bin/env python3
# =============================================================================
# flop_check.py : flop cells against the gate-run flop models
# =============================================================================

import re
import sys

MODELS = {
    'DFFHQNx1_ASAP7_75t_R', 'DFFHQNx2_ASAP7_75t_R', 'DFFHQNx3_ASAP7_75t_R',
    'DFFLQNx1_ASAP7_75t_R', 'DFFLQNx2_ASAP7_75t_R', 'DFFLQNx3_ASAP7_75t_R',
    'DFFASRHQNx1_ASAP7_75t_R'
}
ASYNC = 'DFFASRHQNx1_ASAP7_75t_R'

MODULE_RE = re.compile(r'^\s*module\s+(\S+)')
CELL_RE = re.compile(r'^\s*(\w+_ASAP7_75t_R)\s')
PIN_RE = re.compile(r'^\s*\.(\w+)\((.*)\),?\s*$')
SEQ_RE = re.compile(r'^(DFF|DH|DL|SDF|ICG)')


def read_cells(path):
    cells = []
    module = None
    cell = None
    with open(path) as text:
        for line in text:
            match = MODULE_RE.match(line)
            if match:
                module = match.group(1)
                continue
            match = CELL_RE.match(line)
            if match:
                cell = {'module': module, 'type': match.group(1), 'pins': {}}
                cells.append(cell)
                continue
            if cell is not None:
                match = PIN_RE.match(line)
                if match:
                    cell['pins'][match.group(1)] = match.group(2).strip()
                elif line.strip() == ');':
                    cell = None
    return cells


def main():
    cells = read_cells(sys.argv[1])
    tie_high = {(c['module'], c['pins'].get('H')) for c in cells
                if c['type'].startswith('TIEHI')}

    # Sequential cells without a model
    unknown = sorted({c['type'] for c in cells
                      if SEQ_RE.match(c['type']) and c['type'] not in MODELS})
    for name in unknown:
        print(f'flop_check: no gate-run model for {name}')

    # The model holds its preset or clear value only while the other pin is high
    both = 0
    flops = 0
    for c in cells:
        if c['type'] in MODELS:
            flops += 1
        if c['type'] != ASYNC:
            continue
        tied = [(c['module'], c['pins'].get(pin)) in tie_high for pin in ('RESETN', 'SETN')]
        if not any(tied):
            both += 1
    if both:
        print(f'flop_check: {both} {ASYNC} cells drive both RESETN and SETN from logic')

    if flops == 0:
        print('flop_check: no flops found in the netlist')
    print(f'flop_check: {flops} flops, {len(unknown)} unmodelled flop types, '
          f'{both} with both asynchronous pins driven')
    return 1 if unknown or both or flops == 0 else 0


if __name__ == '__main__':
    sys.exit(main())
