#!/usr/bin/env python3
"""Stuck-at and launch-on-capture coverage of the reference cluster netlist with kyupy"""

import argparse
import re
import sys
import time
from collections import Counter
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / 'dv' / 'ref_cluster'))
import ref_faultsim as faultsim  # noqa: E402

# Targets of the customer requirements
STUCK_AT_TARGET = 90.0
TRANSITION_TARGET = 75.0
INTERVAL_PATTERNS = 64


def chain_lengths(header):
    text = re.sub(r'//[^\n]*', '', Path(header).read_text())
    match = re.search(r'kChainLength\s*=\s*\{(.*?)\};', text, re.S)
    if not match:
        raise faultsim.NetlistError(f'no kChainLength in {header}')
    return [int(value) for value in re.findall(r'\d+', match.group(1))]


def cross_check(netlist, streams, length, observed, grader, samples):
    """kyupy's own LogicSim and fault injection against the grading kernel, 64 patterns"""
    state = faultsim.loaded_state(netlist, streams, length, 0, 64)
    v1, v0, w1, w0 = grader._frames(state)
    good1 = w1[netlist.flop_ppo][:, 0]
    known = (w1[netlist.flop_ppo] | w0[netlist.flop_ppo])[:, 0]
    rng = np.random.default_rng(1)
    sites = rng.choice(len(netlist.site_slot), samples, replace=False)
    values = rng.integers(0, 2, samples)
    runs = [faultsim.kyupy_check(netlist, state, observed, sites, values, level) for level in (0, 1)]
    failures = 0
    for good, _ in runs:
        failures += int(np.count_nonzero((good ^ good1) & known))
    faults = (netlist.site_slot[sites].astype(np.int32), values.astype(np.int8),
              np.zeros(samples, dtype=np.bool_))
    first, _ = faultsim.Grader(netlist, 64).run(streams, length, observed, faults, 64)
    compared = 0
    for index in range(samples):
        detect0, detect1 = runs[0][1][index], runs[1][1][index]
        if detect0 != detect1:
            continue
        compared += 1
        kyupy_first = -1
        if detect0:
            kyupy_first = (int(detect0) & -int(detect0)).bit_length() - 1
        if kyupy_first != first[index]:
            failures += 1
            print(f'  mismatch: {netlist.site_name[sites[index]]} stuck at {values[index]}: '
                  f'kyupy first {kyupy_first}, kernel first {first[index]}')
    print(f'kyupy cross-check: good machine and {compared} of {samples} sampled stuck-at faults '
          f'compared, {failures} mismatches')
    return failures == 0 and compared > samples // 2


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--netlist', required=True)
    parser.add_argument('--patterns', required=True)
    parser.add_argument('--chains', required=True, help='header with kChainLength')
    parser.add_argument('--out', required=True, help='folder for the fault lists')
    parser.add_argument('--count', type=int, help='grade only the first COUNT patterns')
    parser.add_argument('--cross-check', type=int, default=0, metavar='FAULTS')
    parser.add_argument('--targets', action='store_true', help='fail when a target is missed')
    parser.add_argument('--label', default='fault-coverage', help='name in the verdict line')
    parser.add_argument('--vectors', help='write loaded and captured cells of 64 patterns here')
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    start = time.time()

    netlist = faultsim.Netlist(args.netlist, chain_lengths(args.chains))
    patterns, length, streams, masks = faultsim.read_patterns(args.patterns)
    count = min(args.count or patterns, patterns)
    observed = faultsim.observed_flops(netlist, masks)
    print(f'netlist: {len(netlist.flop_names)} scan cells on {len(netlist.chains)} chains, '
          f'{len(netlist.op_code)} primitives, {len(netlist.site_slot)} fault sites; '
          f'{int(observed.sum())} cells observed; {count} of {patterns} patterns at L = {length}')

    ok = True
    grader = faultsim.Grader(netlist)
    if args.cross_check:
        ok &= cross_check(netlist, streams, length, observed, grader, args.cross_check)

    if args.vectors:
        faultsim.write_capture_vectors(netlist, grader, streams, length, 64, args.vectors)

    # Stuck-at 0 and 1, then slow-to-rise and slow-to-fall, at every site
    sites = len(netlist.site_slot)
    slot = np.tile(netlist.site_slot, 4).astype(np.int32)
    value = np.repeat(np.array([0, 1, 0, 1], dtype=np.int8), sites)
    transition = np.repeat(np.array([False, False, True, True]), sites)
    first, unknown = grader.run(streams, length, observed, (slot, value, transition), count)
    if unknown:
        print(f'FAIL fault-coverage: {unknown} unknown values reached unmasked cells')
        ok = False

    shift = np.zeros(4 * sites, dtype=np.bool_)
    for site, stuck in netlist.scan_path_sites:
        shift[stuck * sites + site] = True
    detected = first >= 0
    kinds = ['SA0', 'SA1', 'STR', 'STF']
    lines = []
    modules = {model: Counter() for model in ('stuck-at', 'transition')}
    totals = {model: Counter() for model in ('stuck-at', 'transition')}
    for fault in range(4 * sites):
        kind, site = divmod(fault, sites)
        model = 'stuck-at' if kind < 2 else 'transition'
        module = netlist.site_module[site]
        totals[model][module] += 1
        if not detected[fault] and not shift[fault]:
            modules[model][module] += 1
            lines.append(f'{kinds[kind]} {netlist.site_name[site]} {module}')

    stuck_capture = int(detected[:2 * sites].sum())
    stuck_shift = int((shift[:2 * sites] & ~detected[:2 * sites]).sum())
    stuck = 100.0 * (stuck_capture + stuck_shift) / (2 * sites)
    transition_detected = int(detected[2 * sites:].sum())
    transition = 100.0 * transition_detected / (2 * sites)
    summary = [
        f'stuck-at faults: {2 * sites}, detected {stuck_capture} by the capture and '
        f'{stuck_shift} by the shift, coverage {stuck:.2f}% (target {STUCK_AT_TARGET:.0f}%)',
        f'transition faults (launch on capture): {2 * sites}, detected {transition_detected}, '
        f'coverage {transition:.2f}% (target {TRANSITION_TARGET:.0f}%)',
    ]
    for text in summary:
        print(text)

    with open(out / 'undetected.txt', 'w') as file:
        file.write(f'# Undetected faults of the reference cluster over {count} patterns\n')
        for text in summary:
            file.write(f'# {text}\n')
        file.write('# undetected / graded per module\n')
        for model in ('stuck-at', 'transition'):
            for module in sorted(totals[model]):
                file.write(f'#   {model:10} {module:18} {modules[model][module]:6} / '
                           f'{totals[model][module]}\n')
        file.write('# fault, net, cell pin (- for the stem), module\n')
        file.write('\n'.join(lines) + '\n')
    with open(out / 'first_detect.txt', 'w') as file:
        file.write(f'# First detecting pattern of every detected stuck-at fault, {count} patterns\n')
        file.write('# fault, net, cell pin (- for the stem), pattern, interval, how\n')
        for fault in range(2 * sites):
            kind, site = divmod(fault, sites)
            if detected[fault]:
                file.write(f'{kinds[kind]} {netlist.site_name[site]} {first[fault]} '
                           f'{first[fault] // INTERVAL_PATTERNS} capture\n')
            elif shift[fault]:
                file.write(f'{kinds[kind]} {netlist.site_name[site]} 0 0 shift\n')
    print(f'undetected faults in {out / "undetected.txt"}, first detections in '
          f'{out / "first_detect.txt"} ({time.time() - start:.0f} s)')

    if args.targets:
        if stuck < STUCK_AT_TARGET:
            print(f'FAIL fault-coverage: stuck-at coverage {stuck:.2f}% is below {STUCK_AT_TARGET}%')
            ok = False
        if transition < TRANSITION_TARGET:
            print(f'FAIL fault-coverage: transition coverage {transition:.2f}% is below '
                  f'{TRANSITION_TARGET}%')
            ok = False
    print(f'PASS {args.label}' if ok else f'FAIL {args.label}')
    return 0 if ok else 1


if __name__ == '__main__':
    try:
        sys.exit(main())
    except (faultsim.NetlistError, OSError) as error:
        print(f'FAIL fault-coverage: {error}')
        sys.exit(1)
