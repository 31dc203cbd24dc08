"""Stuck-at and launch-on-capture fault grading of the reference cluster netlist.

kyupy reads the Yosys netlist, resolves its cells into simulation primitives and
levelizes the logic between the scan cells. On that schedule we run a good machine per
block of patterns and then every remaining fault event-driven through its own cone.
Values are dual-rail (a "one" and a "zero" plane, both clear for unknown), so a macro
output or an isolated input stays unknown and a fault is only counted where the
faulty value is known and differs from the good one.

A pattern is one load, a launch pulse and a capture pulse with scan enable low, then
the unload. A stuck-at fault acts in both frames. A transition fault holds its line at
the launch-frame value in the capture frame, in the patterns where the good machine
makes the transition.
"""

import re
from collections import Counter

import numpy as np
from kyupy import numba, verilog
from kyupy import sim as kyupy_sim
from kyupy.sim import SimOps
from kyupy.techlib import TechLib

# Yosys internal gates and the scan-flop wrapper
TECHLIB = TechLib(r"""
$_BUF_ input(A) output(Y) Y=BUF1(A) ;
$_NOT_ input(A) output(Y) Y=INV1(A) ;
$_AND_ input(A,B) output(Y) Y=AND2(A,B) ;
$_NAND_ input(A,B) output(Y) Y=NAND2(A,B) ;
$_OR_ input(A,B) output(Y) Y=OR2(A,B) ;
$_NOR_ input(A,B) output(Y) Y=NOR2(A,B) ;
$_XOR_ input(A,B) output(Y) Y=XOR2(A,B) ;
$_XNOR_ input(A,B) output(Y) Y=XNOR2(A,B) ;
$_ANDNOT_ input(A,B) output(Y) BN=INV1(B) Y=AND2(A,BN) ;
$_ORNOT_ input(A,B) output(Y) BN=INV1(B) Y=OR2(A,BN) ;
$_MUX_ input(A,B,S) output(Y) Y=MUX21(A,B,S) ;
wkl_ref_scan_flop input(clk,rst_n,scan_en,scan_in,d) output(q) DR=AND2(d,rst_n) DI=MUX21(DR,scan_in,scan_en) q=DFF(DI,clk) ;
""")
SCAN_FLOP = 'wkl_ref_scan_flop'
SCAN_IN_PIN = 3

# Primitives of the kernel, the code being the index
PRIMS = ['BUF1', 'INV1', 'AND2', 'NAND2', 'OR2', 'NOR2', 'XOR2', 'XNOR2', 'MUX21']
P_BUF, P_INV, P_AND, P_NAND, P_OR, P_NOR, P_XOR, P_XNOR, P_MUX = range(len(PRIMS))

# Values of the cluster ports during the launch and capture frames: None is unknown
CAPTURE_PORTS = {'rst_n': 1, 'scan_en': 0, 'iso': 1, 'pe_clk_force': 1,
                 'macro_hold': 1, 'macro_wblock': 1}

# Instance names of the RTL and their modules, for the per-module counts
INSTANCE_MODULES = [('flop', 'wkl_ref_scan_flop'), ('filter_rf', 'wkl_ref_bounded_rf'),
                    ('psum_rf', 'wkl_ref_bounded_rf'), ('mac', 'wkl_ref_pe_mac'),
                    ('pe_unit', 'wkl_ref_pe')]


class NetlistError(Exception):
    pass


def _driver(line):
    """Cell or port driving a net, through any forks"""
    node = line.driver
    while node.kind == '__fork__' and len(node.ins) > 0:
        node = node.ins[0].driver
    return node


def _module_of(name):
    path = name.replace('$flatten', '').replace('\\', '')
    path = path.split('$')[0]
    module = 'wkl_ref_cluster'
    for part in path.split('~')[0].split('.'):
        for instance, instance_module in INSTANCE_MODULES:
            if part == instance:
                module = instance_module
        if part.endswith('_reg') and module != 'wkl_ref_scan_flop':
            module = 'wkl_ref_scan_reg'
    return module


class Netlist:
    """The graded netlist: levelized logic, scan cells and fault sites"""

    def __init__(self, path, chain_lengths):
        circuit = verilog.load(path, tlib=TECHLIB)
        unknown = Counter(n.kind for n in circuit.nodes
                          if n.kind not in TECHLIB.cells and n.kind not in
                          ('__fork__', 'input', 'output', '__const0__', '__const1__'))
        if unknown:
            raise NetlistError(f'cells kyupy does not know: {dict(unknown)}')
        self.chains = self._trace_chains(circuit, chain_lengths)
        cell_of_flop = {name: (chain, cell) for chain, names in enumerate(self.chains)
                        for cell, name in enumerate(names)}

        # Dangling nets would stop kyupy's levelizer from reaching their drivers
        io_nodes = set(circuit.io_nodes)
        while True:
            dead = [n for n in circuit.nodes if n.kind == '__fork__' and n not in io_nodes
                    and not any(o is not None for o in n.outs)]
            if not dead:
                break
            for node in dead:
                for line in list(node.ins):
                    if line is not None:
                        line.remove()
                node.remove()
        dead_cells = [n.name for n in circuit.nodes if n.kind != '__fork__' and n not in io_nodes
                      and not any(o is not None for o in n.outs)]
        if dead_cells:
            raise NetlistError(f'{len(dead_cells)} cells drive nothing, e.g. {dead_cells[:3]}')

        # Cell pins by line, taken before kyupy replaces the cells by primitives
        pin_of_line = {}
        for node in circuit.nodes:
            if node.kind in TECHLIB.cells:
                for pin, line in enumerate(node.ins):
                    if line is not None:
                        pin_of_line[line.index] = f'{node.name}/{TECHLIB.pin_name(node.kind, pin)}'

        circuit.resolve_tlib_cells(TECHLIB)
        self.circuit = circuit
        ops = SimOps(circuit)
        code_of = {int(getattr(kyupy_sim, prim)): index for index, prim in enumerate(PRIMS)}
        bad = Counter(kyupy_sim.prim2name.get(int(op), str(op)) for op in ops.ops[:, 0]
                      if int(op) not in code_of)
        if bad:
            raise NetlistError(f'primitives the kernel does not model: {dict(bad)}')
        locs = ops.c_locs
        self.op_code = np.array([code_of[int(op)] for op in ops.ops[:, 0]], dtype=np.int8)
        self.op_out = locs[ops.ops[:, 1]].astype(np.int32)
        self.op_in = locs[ops.ops[:, 2:6]].astype(np.int32)
        self.op_line = ops.ops[:, 1].astype(np.int32)
        self.slots = int(ops.c_len)
        self.zero_slot = int(locs[ops.zero_idx])
        if len(set(self.op_out.tolist())) != len(self.op_out):
            raise NetlistError('two primitives drive one slot')

        # Readers of every slot
        pairs = sorted({(int(s), j) for j in range(len(self.op_out)) for s in self.op_in[j]
                        if s != self.zero_slot})
        self.reader_start = np.zeros(self.slots + 1, dtype=np.int32)
        for slot, _ in pairs:
            self.reader_start[slot + 1] += 1
        self.reader_start = np.cumsum(self.reader_start).astype(np.int32)
        self.reader_op = np.array([j for _, j in pairs], dtype=np.int32)

        # Ports and scan cells
        s_nodes = circuit.s_nodes
        self.flop_names = []
        self.flop_cell = []
        ppi, ppo = [], []
        self.port_slot = {}
        for index, node in enumerate(s_nodes):
            if node.kind == 'DFF':
                self.flop_names.append(node.name)
                self.flop_cell.append(cell_of_flop[node.name])
                ppi.append(locs[ops.ppi_offset + index])
                ppo.append(locs[ops.ppo_offset + index])
            elif node.kind == 'input' and locs[ops.ppi_offset + index] >= 0:
                self.port_slot[node.name] = int(locs[ops.ppi_offset + index])
        self.flop_ppi = np.array(ppi, dtype=np.int32)
        self.flop_ppo = np.array(ppo, dtype=np.int32)
        if len(self.flop_names) != sum(len(c) for c in self.chains):
            raise NetlistError('flops outside the scan chains')
        self.ppo_flop = np.full(self.slots, -1, dtype=np.int32)
        self.ppo_flop[self.flop_ppo] = np.arange(len(ppo), dtype=np.int32)

        # Fault sites: every pin of every cell, that is every stem and branch whose
        # driver is not a node inside a resolved library cell
        pins = np.array(['~' not in circuit.lines[int(line)].driver.name
                         for line in self.op_line], dtype=np.bool_)
        self.site_slot = self.op_out[pins]
        self.site_line = self.op_line[pins]
        self.site_module = [_module_of(_driver(circuit.lines[int(line)]).name)
                            if circuit.lines[int(line)].driver.kind == '__fork__'
                            else _module_of(circuit.lines[int(line)].driver.name)
                            for line in self.site_line]
        self.site_name = [self._site_name(circuit.lines[int(line)], pin_of_line)
                          for line in self.site_line]
        self.scan_path_sites = self._scan_path_sites(circuit)

    @staticmethod
    def _site_name(line, pin_of_line):
        """A stem is named by its net, a branch by its net and the cell pin it feeds"""
        if line.reader.kind == '__fork__':
            return f'{line.reader.name} -'
        if line.reader.kind == 'output':
            return f'{line.driver.name} {line.reader.name}'
        return f'{line.driver.name} {pin_of_line.get(line.index, line.reader.name)}'

    @staticmethod
    def _trace_chains(circuit, chain_lengths):
        """Follows every chain from its scan-out port to its scan-in port"""
        flops = {n.name: n for n in circuit.nodes if n.kind == SCAN_FLOP}
        chains = []
        used = set()
        for chain, length in enumerate(chain_lengths):
            port = circuit.cells.get(f'scan_out[{chain}]')
            if port is None:
                raise NetlistError(f'no port scan_out[{chain}]')
            node = _driver(port.ins[0])
            cells = []
            while node.kind == SCAN_FLOP:
                if node.name in used:
                    raise NetlistError(f'{node.name} sits on two chains')
                used.add(node.name)
                cells.append(node.name)
                node = _driver(node.ins[SCAN_IN_PIN])
            if node.kind != 'input' or node.name != f'scan_in[{chain}]':
                raise NetlistError(f'chain {chain} starts at {node.name}, not scan_in[{chain}]')
            if len(cells) != length:
                raise NetlistError(f'chain {chain} has {len(cells)} cells, the header says {length}')
            chains.append(cells)
        if len(used) != len(flops):
            raise NetlistError(f'{len(flops) - len(used)} scan flops are on no chain')
        return chains

    def _scan_path_sites(self, circuit):
        """Faults that corrupt every shift, as (site index, stuck value) pairs: both
        values on lines that only reach scan-in pins and scan-out ports, and stuck-at 0
        on the scan-enable net"""
        site_of_line = {int(line): index for index, line in enumerate(self.site_line)}
        memo = {}

        def shift_only(line):
            if line.index not in memo:
                reader = line.reader
                if reader.kind == 'MUX21' and reader.name.endswith('~DI'):
                    memo[line.index] = line.reader_pin == 1
                elif reader.kind == 'output':
                    memo[line.index] = reader.name.startswith('scan_out[')
                elif reader.kind == '__fork__':
                    outs = [o for o in reader.outs if o is not None]
                    memo[line.index] = bool(outs) and all(shift_only(o) for o in outs)
                else:
                    memo[line.index] = False
            return memo[line.index]

        result = set()
        for line in circuit.lines:
            if line is not None and line.index in site_of_line and shift_only(line):
                result |= {(site_of_line[line.index], 0), (site_of_line[line.index], 1)}
        pending = [circuit.cells['scan_en']]
        while pending:
            node = pending.pop()
            for line in node.outs:
                if line is None:
                    continue
                if line.index in site_of_line:
                    result.add((site_of_line[line.index], 0))
                if line.reader.kind == '__fork__':
                    pending.append(line.reader)
        return sorted(result)


def read_patterns(path):
    """Stimulus streams and masks written by wkl_ref_patterns"""
    with open(path, 'rb') as file:
        data = file.read()
    if data[:8] != b'WKLREFP1':
        raise NetlistError(f'{path} is not a pattern file')
    patterns, length, chains = np.frombuffer(data, dtype=np.uint32, count=3, offset=8)
    words = np.frombuffer(data, dtype=np.uint64, offset=20)
    expected = int(patterns) * int(chains) * 4 + int(chains) * 4
    if words.size != expected:
        raise NetlistError(f'{path} holds {words.size} words, expected {expected}')
    streams = words[:int(patterns) * int(chains) * 4].reshape(int(patterns), int(chains), 4)
    masks = words[int(patterns) * int(chains) * 4:].reshape(int(chains), 4)
    return int(patterns), int(length), streams, masks


def _bit(words, index):
    return (words[..., index >> 6] >> np.uint64(index & 63)) & np.uint64(1)


def loaded_state(netlist, streams, length, first, count):
    """Bit-parallel cell values after the loads of patterns first..first+count-1.
    Cell i of a chain of length Lc holds the stimulus bit of shift cycle i + L - Lc."""
    words = (count + 63) // 64
    state = np.zeros((len(netlist.flop_names), words), dtype=np.uint64)
    block = streams[first:first + count]
    weights = np.uint64(1) << (np.arange(count, dtype=np.uint64) % np.uint64(64))
    for flop, (chain, cell) in enumerate(netlist.flop_cell):
        cycle = cell + length - len(netlist.chains[chain])
        bits = _bit(block[:, chain, :], cycle)
        for word in range(words):
            part = slice(word * 64, min(count, word * 64 + 64))
            state[flop, word] = np.bitwise_or.reduce(bits[part] * weights[part])
    return state


def observed_flops(netlist, masks):
    """A cell is observed unless the mask of its chain covers its shift cycle"""
    return np.array([_bit(masks[chain], cell) == 0 for chain, cell in netlist.flop_cell],
                    dtype=np.bool_)


@numba.njit(cache=True, inline='always')
def _eval(code, a1, a0, b1, b0, s1, s0):
    if code == P_BUF:
        return a1, a0
    if code == P_INV:
        return a0, a1
    if code == P_AND or code == P_NAND:
        o1, o0 = a1 & b1, a0 | b0
    elif code == P_OR or code == P_NOR:
        o1, o0 = a1 | b1, a0 & b0
    elif code == P_XOR or code == P_XNOR:
        o1, o0 = (a1 & b0) | (a0 & b1), (a1 & b1) | (a0 & b0)
    else:
        return (s0 & a1) | (s1 & b1) | (a1 & b1), (s0 & a0) | (s1 & b0) | (a0 & b0)
    if code == P_NAND or code == P_NOR or code == P_XNOR:
        return o0, o1
    return o1, o0


@numba.njit(cache=True)
def good_frame(op_code, op_out, op_in, v1, v0):
    """Evaluates every primitive in order, in place"""
    for j in range(op_code.shape[0]):
        a, b, s = op_in[j, 0], op_in[j, 1], op_in[j, 2]
        o = op_out[j]
        for w in range(v1.shape[1]):
            v1[o, w], v0[o, w] = _eval(op_code[j], v1[a, w], v0[a, w], v1[b, w], v0[b, w],
                                       v1[s, w], v0[s, w])


@numba.njit(cache=True)
def _heap_push(heap, size, value):
    i = size
    heap[i] = value
    while i > 0:
        parent = (i - 1) >> 1
        if heap[parent] <= heap[i]:
            break
        heap[parent], heap[i] = heap[i], heap[parent]
        i = parent
    return size + 1


@numba.njit(cache=True)
def _heap_pop(heap, size):
    top = heap[0]
    size -= 1
    heap[0] = heap[size]
    i = 0
    while True:
        left = 2 * i + 1
        if left >= size:
            break
        child = left
        if left + 1 < size and heap[left + 1] < heap[left]:
            child = left + 1
        if heap[i] <= heap[child]:
            break
        heap[i], heap[child] = heap[child], heap[i]
        i = child
    return top, size


@numba.njit(cache=True)
def _frame(op_code, op_out, op_in, reader_start, reader_op, g1, g0, f1, f0, touched, stamp,
           queued, heap, site, force1, force0, force_mask, inject_slots, inject1, inject0,
           ppo_flop, changed):
    """One frame of a faulty machine. Values of slots stamped in touched live in f1/f0,
    every other slot has its good value. The flops whose D value differs from the good
    machine are written to changed, and their number is returned."""
    words = g1.shape[1]
    size = 0
    count = 0
    for k in range(inject_slots.shape[0]):
        slot = inject_slots[k]
        touched[slot] = stamp
        for w in range(words):
            f1[slot, w] = inject1[k, w]
            f0[slot, w] = inject0[k, w]
        for r in range(reader_start[slot], reader_start[slot + 1]):
            j = reader_op[r]
            if queued[j] != stamp:
                queued[j] = stamp
                size = _heap_push(heap, size, j)
    if site >= 0:
        differs = False
        for w in range(words):
            n1 = (g1[site, w] & ~force_mask[w]) | (force1[w] & force_mask[w])
            n0 = (g0[site, w] & ~force_mask[w]) | (force0[w] & force_mask[w])
            f1[site, w] = n1
            f0[site, w] = n0
            if n1 != g1[site, w] or n0 != g0[site, w]:
                differs = True
        if differs:
            touched[site] = stamp
            if ppo_flop[site] >= 0:
                changed[count] = ppo_flop[site]
                count += 1
            for r in range(reader_start[site], reader_start[site + 1]):
                j = reader_op[r]
                if queued[j] != stamp:
                    queued[j] = stamp
                    size = _heap_push(heap, size, j)
    while size > 0:
        j, size = _heap_pop(heap, size)
        o = op_out[j]
        a, b, s = op_in[j, 0], op_in[j, 1], op_in[j, 2]
        differs = False
        for w in range(words):
            a1 = f1[a, w] if touched[a] == stamp else g1[a, w]
            a0 = f0[a, w] if touched[a] == stamp else g0[a, w]
            b1 = f1[b, w] if touched[b] == stamp else g1[b, w]
            b0 = f0[b, w] if touched[b] == stamp else g0[b, w]
            s1 = f1[s, w] if touched[s] == stamp else g1[s, w]
            s0 = f0[s, w] if touched[s] == stamp else g0[s, w]
            n1, n0 = _eval(op_code[j], a1, a0, b1, b0, s1, s0)
            if o == site:
                n1 = (n1 & ~force_mask[w]) | (force1[w] & force_mask[w])
                n0 = (n0 & ~force_mask[w]) | (force0[w] & force_mask[w])
            f1[o, w] = n1
            f0[o, w] = n0
            if n1 != g1[o, w] or n0 != g0[o, w]:
                differs = True
        if not differs:
            continue
        touched[o] = stamp
        if ppo_flop[o] >= 0:
            changed[count] = ppo_flop[o]
            count += 1
        for r in range(reader_start[o], reader_start[o + 1]):
            k = reader_op[r]
            if queued[k] != stamp:
                queued[k] = stamp
                size = _heap_push(heap, size, k)
    return count


@numba.njit(cache=True)
def grade_block(op_code, op_out, op_in, reader_start, reader_op, ppo_flop, flop_ppi,
                flop_ppo, observed, g1a, g0a, g1b, g0b, f1, f0, touched, queued, heap, stamp0,
                fault_slot, fault_value, fault_transition, fault_active, valid, first_pattern,
                block_start):
    """Simulates every active fault over one block and records its first detection.
    g1a/g0a hold the launch frame, g1b/g0b the capture frame."""
    words = g1a.shape[1]
    ones = np.full(words, np.uint64(0xFFFFFFFFFFFFFFFF))
    zeros = np.zeros(words, dtype=np.uint64)
    changed = np.empty(flop_ppo.shape[0] + 1, dtype=np.int32)
    changed2 = np.empty(flop_ppo.shape[0] + 1, dtype=np.int32)
    no_slots = np.empty(0, dtype=np.int32)
    no_values = np.empty((0, words), dtype=np.uint64)
    stamp = stamp0
    for fault in range(fault_slot.shape[0]):
        if not fault_active[fault]:
            continue
        site = fault_slot[fault]
        value = fault_value[fault]
        force1 = ones if value == 1 else zeros
        force0 = zeros if value == 1 else ones
        if fault_transition[fault]:
            # Slow to rise holds 0 where the good line goes 0 to 1, slow to fall the reverse
            mask = np.empty(words, dtype=np.uint64)
            any_active = False
            for w in range(words):
                if value == 0:
                    mask[w] = g0a[site, w] & g1b[site, w] & valid[w]
                else:
                    mask[w] = g1a[site, w] & g0b[site, w] & valid[w]
                if mask[w] != 0:
                    any_active = True
            if not any_active:
                continue
            stamp += 1
            count = _frame(op_code, op_out, op_in, reader_start, reader_op, g1b, g0b, f1, f0,
                           touched, stamp, queued, heap, site, force1, force0, mask, no_slots,
                           no_values, no_values, ppo_flop, changed2)
        else:
            stamp += 1
            count1 = _frame(op_code, op_out, op_in, reader_start, reader_op, g1a, g0a, f1, f0,
                            touched, stamp, queued, heap, site, force1, force0, ones, no_slots,
                            no_values, no_values, ppo_flop, changed)
            slots = np.empty(count1, dtype=np.int32)
            values1 = np.empty((count1, words), dtype=np.uint64)
            values0 = np.empty((count1, words), dtype=np.uint64)
            for k in range(count1):
                flop = changed[k]
                slots[k] = flop_ppi[flop]
                for w in range(words):
                    values1[k, w] = f1[flop_ppo[flop], w]
                    values0[k, w] = f0[flop_ppo[flop], w]
            stamp += 1
            count = _frame(op_code, op_out, op_in, reader_start, reader_op, g1b, g0b, f1, f0,
                           touched, stamp, queued, heap, site, force1, force0, ones, slots,
                           values1, values0, ppo_flop, changed2)
        first = -1
        for w in range(words):
            detect = np.uint64(0)
            for k in range(count):
                flop = changed2[k]
                if observed[flop]:
                    slot = flop_ppo[flop]
                    detect |= (f1[slot, w] & g0b[slot, w]) | (f0[slot, w] & g1b[slot, w])
            detect &= valid[w]
            if detect != 0:
                bit = 0
                while not (detect >> np.uint64(bit)) & np.uint64(1):
                    bit += 1
                first = block_start + 64 * w + bit
                break
        if first >= 0:
            first_pattern[fault] = first
            fault_active[fault] = False
    return stamp


class Grader:
    """Good machine and fault grading over a pattern set"""

    def __init__(self, netlist, block_patterns=256):
        self.n = netlist
        self.block = block_patterns
        self.words = block_patterns // 64
        n = netlist
        self.constants = {}
        for name, slot in n.port_slot.items():
            base = re.sub(r'\[\d+\]$', '', name)
            self.constants[slot] = CAPTURE_PORTS.get(base)

    def _frames(self, state):
        """Good launch and capture frames from the loaded state"""
        n = self.n
        words = state.shape[1]
        v1 = np.zeros((n.slots, words), dtype=np.uint64)
        v0 = np.zeros((n.slots, words), dtype=np.uint64)
        v0[n.zero_slot] = ~np.uint64(0)
        for slot, value in self.constants.items():
            if value == 1:
                v1[slot] = ~np.uint64(0)
            elif value == 0:
                v0[slot] = ~np.uint64(0)
        v1[n.flop_ppi] = state
        v0[n.flop_ppi] = ~state
        good_frame(n.op_code, n.op_out, n.op_in, v1, v0)
        w1, w0 = v1.copy(), v0.copy()
        w1[n.flop_ppi] = v1[n.flop_ppo]
        w0[n.flop_ppi] = v0[n.flop_ppo]
        good_frame(n.op_code, n.op_out, n.op_in, w1, w0)
        return v1, v0, w1, w0

    def run(self, streams, length, observed, faults, patterns, progress=None):
        """faults: arrays (slot, value, transition). Returns the first detecting pattern
        of every fault (-1 when undetected) and the count of unknown observed cells."""
        n = self.n
        slot, value, transition = faults
        active = np.ones(len(slot), dtype=np.bool_)
        first = np.full(len(slot), -1, dtype=np.int64)
        f1 = np.zeros((n.slots, self.words), dtype=np.uint64)
        f0 = np.zeros((n.slots, self.words), dtype=np.uint64)
        touched = np.zeros(n.slots, dtype=np.int64)
        queued = np.zeros(len(n.op_code), dtype=np.int64)
        heap = np.zeros(len(n.op_code), dtype=np.int32)
        stamp = 0
        unknown = 0
        for start in range(0, patterns, self.block):
            count = min(self.block, patterns - start)
            state = np.zeros((len(n.flop_names), self.words), dtype=np.uint64)
            loaded = loaded_state(n, streams, length, start, count)
            state[:, :loaded.shape[1]] = loaded
            valid = np.zeros(self.words, dtype=np.uint64)
            for w in range(self.words):
                bits = max(0, min(64, count - 64 * w))
                valid[w] = np.uint64((1 << bits) - 1) if bits < 64 else ~np.uint64(0)
            g1a, g0a, g1b, g0b = self._frames(state)
            known = g1b[n.flop_ppo] | g0b[n.flop_ppo]
            unknown += int(np.count_nonzero(~known[observed] & valid))
            stamp = grade_block(n.op_code, n.op_out, n.op_in, n.reader_start, n.reader_op,
                                n.ppo_flop, n.flop_ppi, n.flop_ppo, observed, g1a, g0a, g1b,
                                g0b, f1, f0, touched, queued, heap, stamp, slot, value,
                                transition, active, valid, first, start)
            if progress:
                progress(start + count, int(np.count_nonzero(first >= 0)))
        return first, unknown


def kyupy_check(netlist, state, observed, sites, values, ones_source):
    """Runs the good machine and stuck-at faults on kyupy's own LogicSim with its own
    fault injection, over 64 patterns, with the unknown inputs at ones_source. Returns
    the captured flop values and the detection word of every fault."""
    from kyupy.logic_sim import LogicSim
    sim = LogicSim(netlist.circuit, sims=64, m=2)
    s_nodes = netlist.circuit.s_nodes
    sim.s[0, :, 0, :] = 0
    for index, node in enumerate(s_nodes):
        if node.kind == 'input':
            base = re.sub(r'\[\d+\]$', '', node.name)
            level = CAPTURE_PORTS.get(base, ones_source)
            sim.s[0, index, 0, :] = 255 if level == 1 else 0
    flop_index = [index for index, node in enumerate(s_nodes) if node.kind == 'DFF']
    loaded = state[:, 0].copy().view(np.uint8).reshape(-1, 8)

    def capture(line=-1, value=0):
        sim.s[0, flop_index, 0, :] = loaded
        for _ in range(2):
            sim.s_to_c()
            sim.c_prop(fault_line=line, fault_mask=np.full(8, 255, dtype=np.uint8),
                       fault_model=value)
            sim.c_to_s()
            sim.s_ppo_to_ppi()
        return sim.s[0, flop_index, 0, :].copy().view(np.uint64)[:, 0]

    good = capture()
    detect = np.array([np.uint64(np.bitwise_or.reduce((capture(int(netlist.site_line[site]), int(value))
                                                       ^ good)[observed]))
                       for site, value in zip(sites, values)], dtype=np.uint64)
    return good, detect


def write_capture_vectors(netlist, grader, streams, length, count, path):
    """Loaded and captured cell values of the good machine for the RTL capture test: the
    chain lengths, then one line per pattern and chain with two hex words, bit i for
    cell i"""
    state = loaded_state(netlist, streams, length, 0, count)
    _, _, w1, w0 = grader._frames(state)
    captured, known = w1[netlist.flop_ppo], w1[netlist.flop_ppo] | w0[netlist.flop_ppo]
    with open(path, 'w') as file:
        for cells in netlist.chains:
            file.write(f'{len(cells):016x}\n')
        for pattern in range(count):
            word, bit = divmod(pattern, 64)
            for cells in netlist.chains:
                loaded_word = expected_word = 0
                for cell, name in enumerate(cells):
                    flop = netlist.flop_names.index(name)
                    if not (known[flop, word] >> np.uint64(bit)) & np.uint64(1):
                        raise NetlistError(f'{name} captures an unknown value')
                    loaded_word |= int((state[flop, word] >> np.uint64(bit)) & np.uint64(1)) << cell
                    expected_word |= int((captured[flop, word] >> np.uint64(bit)) & np.uint64(1)) << cell
                file.write(f'{loaded_word:016x} {expected_word:016x}\n')
