#!/usr/bin/env python3
"""Fault sample, replayed captures and fault-injecting netlist for the attribution runs"""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / 'ref_cluster'))
import ref_faultsim as faultsim  # noqa: E402
from kyupy import verilog  # noqa: E402

INTERVAL_PATTERNS = 64
CLUSTERS = 16
SESSION_PATTERNS = 4096
FAULT_SELECT_WIDTH = 16
CLUSTER_PORTS = ('scan_out', 'clu_shr_out')


class AttribError(Exception):
    pass


def chain_lengths(header):
    text = re.sub(r'//[^\n]*', '', Path(header).read_text())
    match = re.search(r'kChainLength\s*=\s*\{(.*?)\};', text, re.S)
    if not match:
        raise AttribError(f'no kChainLength in {header}')
    return [int(value) for value in re.findall(r'\d+', match.group(1))]


# Sample

def read_first_detect(path):
    """Detected stuck-at faults of a coverage run as (site name, value, first pattern)"""
    faults = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line or line.startswith('#'):
            continue
        fields = line.split()
        if len(fields) != 6 or fields[0] not in ('SA0', 'SA1') or fields[5] not in ('capture', 'shift'):
            raise AttribError(f'{path}:{number}: cannot read "{line}"')
        pattern, interval = int(fields[3]), int(fields[4])
        if interval != pattern // INTERVAL_PATTERNS:
            raise AttribError(f'{path}:{number}: interval {interval} does not hold pattern {pattern}')
        faults.append((f'{fields[1]} {fields[2]}', int(fields[0][2]), pattern))
    if not faults:
        raise AttribError(f'{path} lists no detected fault')
    return faults


def grade_sample(netlist, streams, length, observed, patterns, count, rng):
    """Draws stuck-at faults at random and grades them over the first patterns until
    every interval in them holds its share of count detected faults. Scan-path faults
    count as detected by pattern 0, as in the coverage run."""
    sites = len(netlist.site_slot)
    order = rng.permutation(2 * sites)
    shift = set(netlist.scan_path_sites)
    grader = faultsim.Grader(netlist)
    intervals = patterns // INTERVAL_PATTERNS
    quota = [count // intervals + (1 if interval < count % intervals else 0)
             for interval in range(intervals)]
    buckets = [[] for _ in range(intervals)]
    for start in range(0, len(order), 4096):
        chunk = order[start:start + 4096]
        site, value = chunk % sites, chunk // sites
        first, _ = grader.run(streams, length, observed,
                              (netlist.site_slot[site].astype(np.int32), value.astype(np.int8),
                               np.zeros(len(chunk), dtype=np.bool_)), patterns)
        for index in range(len(chunk)):
            pattern = 0 if (int(site[index]), int(value[index])) in shift else int(first[index])
            if pattern < 0:
                continue
            bucket = buckets[pattern // INTERVAL_PATTERNS]
            if len(bucket) < quota[pattern // INTERVAL_PATTERNS]:
                bucket.append((netlist.site_name[site[index]], int(value[index]), pattern))
        if all(len(bucket) == share for bucket, share in zip(buckets, quota)):
            return [fault for bucket in buckets for fault in bucket]
    raise AttribError(f'too few faults are first detected in some interval of {patterns} patterns')


# Replayed captures

def good_captures(netlist, streams, length, patterns):
    """Cell values after the capture pulse of every pattern, from kyupy's good machine,
    as [pattern, chain, word] with bit i of the chain for cell i"""
    grader = faultsim.Grader(netlist)
    result = np.zeros((patterns, len(netlist.chains), 4), dtype=np.uint64)
    for start in range(0, patterns, grader.block):
        count = min(grader.block, patterns - start)
        state = faultsim.loaded_state(netlist, streams, length, start, count)
        _, _, w1, w0 = grader._frames(state)
        captured = w1[netlist.flop_ppo]
        known = captured | w0[netlist.flop_ppo]
        for flop, (chain, cell) in enumerate(netlist.flop_cell):
            known_bits = np.unpackbits(known[flop].view(np.uint8), bitorder='little')[:count]
            if not known_bits.all():
                raise AttribError(f'{netlist.flop_names[flop]} captures an unknown value')
            bits = np.unpackbits(captured[flop].view(np.uint8), bitorder='little')[:count]
            result[start:start + count, chain, cell >> 6] |= bits.astype(np.uint64) << np.uint64(cell & 63)
    return result


def write_captures(path, captures):
    patterns, chains, _ = captures.shape
    with open(path, 'wb') as file:
        file.write(b'WKLATTC1')
        file.write(np.array([patterns, chains], dtype='<u4').tobytes())
        file.write(captures.astype('<u8').tobytes())


# Fault injection

def site_lines(circuit, names):
    """Lines of the unresolved circuit for the given site names, named as the grader
    names them"""
    wanted = set(names)
    found = defaultdict(list)
    for line in circuit.lines:
        if line is None:
            continue
        reader = line.reader
        if reader.kind == '__fork__':
            name = f'{reader.name} -'
        elif reader.kind == 'output':
            name = f'{line.driver.name} {reader.name}'
        else:
            pin = faultsim.TECHLIB.pin_name(reader.kind, line.reader_pin)
            name = f'{line.driver.name} {reader.name}/{pin}'
        if name in wanted:
            found[name].append(line)
    for name in wanted:
        if len(found[name]) != 1:
            raise AttribError(f'site "{name}" matches {len(found[name])} lines of the netlist')
    return {name: lines[0] for name, lines in found.items()}


def terminal_readers(line):
    """Cell pins and ports that a line reaches through fan-out points"""
    if line.reader.kind != '__fork__':
        return [line]
    result = []
    for out in line.reader.outs:
        if out is not None:
            result.extend(terminal_readers(out))
    return result


def port_bit(name):
    match = re.fullmatch(r'(.*?)(?:\[(\d+)\])?', name)
    return match.group(1), None if match.group(2) is None else int(match.group(2))


class SimNetlist:
    """The simulation netlist as text, with its cell instances and their pin lines"""

    def __init__(self, path):
        self.lines = Path(path).read_text().splitlines()
        self.instances = {}
        self.ports = []
        current = None
        for number, text in enumerate(self.lines):
            port = re.fullmatch(r'  (input|output) (?:\[(\d+):0\] )?(\w+);', text)
            if port and current is None:
                self.ports.append((port.group(1), int(port.group(2) or 0) + 1, port.group(3)))
                continue
            header = re.fullmatch(r'  (\S+) +(\S+) +\(', text)
            if header:
                current = {}
                self.instances[header.group(2).removeprefix('\\')] = current
                continue
            pin = re.fullmatch(r'    \.(\w+)\((.*)\),?', text)
            if pin and current is not None:
                current[pin.group(1)] = number
        if not self.lines[2].startswith('module wkl_ref_cluster('):
            raise AttribError('the simulation netlist does not start with module wkl_ref_cluster')

    def inject(self, instance, pin, width, faults):
        """faults: fault index -> (mask, value). The pin takes the stuck value on the
        masked bits while attrib_fault selects that fault."""
        if instance not in self.instances or pin not in self.instances[instance]:
            raise AttribError(f'no pin {instance}/{pin} in the simulation netlist')
        number = self.instances[instance][pin]
        match = re.fullmatch(r'(    \.\w+\()(.*)(\),?)', self.lines[number])
        self.lines[number] = match.group(1) + select(match.group(2), width, faults) + match.group(3)


def select(expression, width, faults):
    text = f'({expression})'
    for index, (mask, value) in sorted(faults.items(), reverse=True):
        if width == 1:
            forced = "1'b1" if value else "1'b0"
        elif value:
            forced = f"(({expression}) | {width}'h{mask:x})"
        else:
            forced = f"(({expression}) & ~{width}'h{mask:x})"
        text = f"(attrib_fault == {FAULT_SELECT_WIDTH}'d{index}) ? {forced} : {text}"
    return f'({text})'


def write_injected_netlist(evert_path, sim_path, out_path, sample):
    """The simulation netlist with a fault-select mux on every cell pin and port that
    a sampled fault reaches, under a wrapper that applies the faults on output ports.
    We place a fault on the pins that its site reaches through fan-out points rather
    than on a net, because the two netlists share every gate name but not every net
    name. A macro or clock-gate port of the grader's netlist is a pin of that instance
    in the simulation netlist."""
    circuit = verilog.load(evert_path, tlib=faultsim.TECHLIB)
    lines = site_lines(circuit, [fault['site'] for fault in sample])
    sim = SimNetlist(sim_path)

    # Widths of the macro and clock-gate pins that the grader's netlist exposes as ports
    widths = defaultdict(int)
    for node in circuit.io_nodes:
        base, bit = port_bit(node.name)
        widths[base] = max(widths[base], 1 if bit is None else bit + 1)

    pins = defaultdict(lambda: defaultdict(lambda: [0, 0]))
    outputs = defaultdict(lambda: defaultdict(lambda: [0, 0]))
    for fault in sample:
        for reader in terminal_readers(lines[fault['site']]):
            node = reader.reader
            if node.kind == 'output':
                base, bit = port_bit(node.name)
                if base in CLUSTER_PORTS:
                    target = outputs[base][fault['index']]
                else:
                    instance, pin = base.rsplit('.', 1)
                    width = widths[base]
                    target = pins[(instance, pin, width)][fault['index']]
                target[0] |= 1 << (bit or 0)
            else:
                pin = faultsim.TECHLIB.pin_name(node.kind, reader.reader_pin)
                target = pins[(node.name, pin, 1)][fault['index']]
                target[0] |= 1
            target[1] = fault['value']
    for (instance, pin, width), faults in pins.items():
        sim.inject(instance, pin, width, {index: tuple(entry) for index, entry in faults.items()})

    sim.lines[2] = sim.lines[2].replace('module wkl_ref_cluster(',
                                        'module wkl_attrib_cluster_netlist(attrib_fault, ', 1)
    sim.lines.insert(3, f'  input [{FAULT_SELECT_WIDTH - 1}:0] attrib_fault;')

    # Wrapper with the output-port faults
    wrapper = ['', 'module wkl_attrib_cluster (',
               f'    input logic [{FAULT_SELECT_WIDTH - 1}:0] attrib_fault,']
    for position, (direction, width, name) in enumerate(sim.ports):
        comma = ',' if position + 1 < len(sim.ports) else ''
        wrapper.append(f'    {direction} logic [{width - 1}:0] {name}{comma}')
    wrapper.append(');')
    connections = ['.attrib_fault(attrib_fault)']
    for direction, width, name in sim.ports:
        if direction == 'output':
            wrapper.append(f'  logic [{width - 1}:0] netlist_{name};')
            connections.append(f'.{name}(netlist_{name})')
        else:
            connections.append(f'.{name}({name})')
    wrapper.append('  wkl_attrib_cluster_netlist netlist (' + ', '.join(connections) + ');')
    for direction, width, name in sim.ports:
        if direction == 'output':
            faults = {index: tuple(entry) for index, entry in outputs[name].items()}
            wrapper.append(f'  assign {name} = {select(f"netlist_{name}", width, faults)};')
    wrapper.append('endmodule')
    Path(out_path).write_text('\n'.join(sim.lines + wrapper) + '\n')
    return sum(len(faults) for faults in pins.values()) + sum(len(f) for f in outputs.values())


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--netlist', required=True, help='netlist graded by kyupy')
    parser.add_argument('--sim-netlist', required=True, help='the same netlist with its macros')
    parser.add_argument('--patterns', required=True)
    parser.add_argument('--chains', required=True, help='header with kChainLength')
    parser.add_argument('--out', required=True)
    parser.add_argument('--first-detect', help='first detections of a coverage run to sample from')
    parser.add_argument('--grade', type=int, metavar='PATTERNS',
                        help='draw faults detected within the first PATTERNS instead, spread '
                        'evenly over their intervals')
    parser.add_argument('--faults', type=int, required=True)
    parser.add_argument('--seed', type=int, required=True)
    parser.add_argument('--full-control', action='store_true',
                        help='the fault-free control runs the whole session')
    args = parser.parse_args()
    if (args.first_detect is None) == (args.grade is None):
        raise AttribError('give exactly one of --first-detect and --grade')
    if not 1 <= args.faults < 1 << FAULT_SELECT_WIDTH:
        raise AttribError(f'--faults must be 1 to {(1 << FAULT_SELECT_WIDTH) - 1}')
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)

    netlist = faultsim.Netlist(args.netlist, chain_lengths(args.chains))
    patterns, length, streams, masks = faultsim.read_patterns(args.patterns)
    observed = faultsim.observed_flops(netlist, masks)

    # Faults, each in a random cluster slot
    if args.first_detect:
        detected = read_first_detect(args.first_detect)
        if len(detected) < args.faults:
            raise AttribError(f'{args.first_detect} lists only {len(detected)} detected faults')
        drawn = [detected[index] for index in rng.choice(len(detected), args.faults, replace=False)]
        source = f'{args.faults} of the {len(detected)} detected faults in {args.first_detect}'
    else:
        if args.grade % INTERVAL_PATTERNS or not 0 < args.grade <= patterns:
            raise AttribError(f'--grade must be a multiple of {INTERVAL_PATTERNS} up to {patterns}')
        drawn = grade_sample(netlist, streams, length, observed, args.grade, args.faults, rng)
        source = f'{args.faults} faults first detected within the first {args.grade} patterns'
    slots = rng.integers(0, CLUSTERS, len(drawn) + 1)
    sample = [{'index': index + 1, 'site': site, 'value': value, 'pattern': pattern,
               'slot': int(slots[index + 1])} for index, (site, value, pattern) in enumerate(drawn)]

    # Captures up to one interval past the last one a run votes
    last_interval = max(fault['pattern'] for fault in sample) // INTERVAL_PATTERNS
    control_intervals = SESSION_PATTERNS // INTERVAL_PATTERNS if args.full_control else last_interval + 1
    recorded = min(SESSION_PATTERNS, (control_intervals + 1) * INTERVAL_PATTERNS)
    if recorded > patterns:
        raise AttribError(f'{args.patterns} holds {patterns} patterns, the runs need {recorded}')
    write_captures(out / 'captures.bin', good_captures(netlist, streams, length, recorded))

    muxes = write_injected_netlist(args.netlist, args.sim_netlist, out / 'wkl_attrib_cluster.v', sample)

    with open(out / 'faults.txt', 'w') as file:
        file.write(f'# {source}, seed {args.seed}\n')
        file.write('# control: slot, intervals to vote\n')
        file.write(f'control {int(slots[0])} {control_intervals}\n')
        file.write('# fault: index, stuck value, slot, first detecting pattern, site\n')
        for fault in sample:
            file.write(f"fault {fault['index']} {fault['value']} {fault['slot']} {fault['pattern']} "
                       f"{fault['site']}\n")
    intervals = np.bincount([fault['pattern'] // INTERVAL_PATTERNS for fault in sample])
    print(f'{source}: {len(sample)} faults, {muxes} fault-select muxes, {recorded} captures '
          f'recorded, faults per interval {intervals.tolist()}')
    return 0


if __name__ == '__main__':
    try:
        sys.exit(main())
    except (AttribError, faultsim.NetlistError, OSError) as error:
        print(f'FAIL attribution setup: {error}')
        sys.exit(1)
