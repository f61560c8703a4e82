from collections import deque, namedtuple
from dataclasses import dataclass, field, replace

import numpy as np

import wtn_model as wm

MEMORIES = 4
MAX_WORDS = 4096
MAX_WIDTH = 32
MAX_ELEMENTS = 8
MAX_OPS = 4
MAX_SEGMENTS = 32
SEGS_SATURATED = 63
ADDRESS_WIDTH = 12
DATA_WIDTH = 32

# operation codes of MBIST_ELEMk
R0, R1, W0, W1 = range(4)
OP_NAMES = ('r0', 'r1', 'w0', 'w1')
UP, DOWN = 0, 1
SOLID, CHECKERBOARD = 0, 1

# operations of bit k of an address-line test
ALT_WRITE_ZERO, ALT_WRITE_ONES, ALT_READ_ZERO, ALT_READ_ONES = range(4)

# FAIL_MAP, STATUS.MBIST_FAIL, FAULT.DET and the first failure, in rising clk_sys edges after the compare
FAIL_LIMIT = 8

REGISTER_OFFSETS = {
    'cfg_mbist': 0x0A0,
    **{f'mbist_mem{memory}': 0x0A4 + 4 * memory for memory in range(MEMORIES)},
    'mbist_march': 0x0B4,
    **{f'mbist_elem{step}': 0x0B8 + 4 * step for step in range(MAX_ELEMENTS)},
}
STATUS_OFFSETS = {'mbist_status0': 0x0D8, 'mbist_status1': 0x0DC, 'mbist_status2': 0x0E0}

STATUS_MBIST_FAIL = 1 << 20
STATUS_SEGS_SHIFT = 21


# march program

@dataclass(frozen=True)
class Element:
    order: int = UP
    count: int = 0
    codes: tuple = (R0, R0, R0, R0)

    @classmethod
    def of(cls, order, *names):
        codes = tuple(OP_NAMES.index(name) for name in names)
        return cls(order, len(codes), codes + (R0,) * (MAX_OPS - len(codes)))

    @classmethod
    def from_word(cls, word):
        return cls(word & 1, (word >> 4) & 7, tuple((word >> (8 + 2 * index)) & 3 for index in range(MAX_OPS)))

    def word(self):
        word = (self.order & 1) | (self.count & 7) << 4
        for index, code in enumerate(self.codes):
            word |= (code & 3) << (8 + 2 * index)
        return word

    def operations(self):
        return self.codes[:self.count]

    def __str__(self):
        arrow = 'up' if self.order == UP else 'down'
        return f'{arrow}({",".join(OP_NAMES[code] for code in self.operations())})'


MARCH_C_MINUS = (
    Element.of(UP, 'w0'),
    Element.of(UP, 'r0', 'w1'),
    Element.of(UP, 'r1', 'w0'),
    Element.of(DOWN, 'r0', 'w1'),
    Element.of(DOWN, 'r1', 'w0'),
    Element.of(UP, 'r0'),
)


# configuration

@dataclass
class Descriptor:
    words: int = MAX_WORDS
    width: int = MAX_WIDTH
    latency: int = 1
    group: int = 0

    def word(self):
        return ((self.words & 0x1FFF) | (self.width & 0x3F) << 16 | (self.latency & 3) << 24
                | (self.group & 3) << 28)

    @classmethod
    def from_word(cls, word):
        return cls(word & 0x1FFF, (word >> 16) & 0x3F, (word >> 24) & 3, (word >> 28) & 3)

    def mask(self):
        return (1 << self.width) - 1


def reset_program():
    return list(MARCH_C_MINUS) + [Element()] * (MAX_ELEMENTS - len(MARCH_C_MINUS))


@dataclass
class MbistConfig:
    enable: int = 0
    stop_on_fail: bool = False
    seg_words: int = 512
    memories: list = field(default_factory=lambda: [Descriptor() for _ in range(MEMORIES)])
    elements: int = len(MARCH_C_MINUS)
    background: int = SOLID
    program: list = field(default_factory=reset_program)

    def register_words(self):
        words = {'cfg_mbist': (self.enable & 0xF) | int(self.stop_on_fail) << 4 | (self.seg_words & 0x1FFF) << 8}
        for memory, descriptor in enumerate(self.memories):
            words[f'mbist_mem{memory}'] = descriptor.word()
        words['mbist_march'] = (self.elements & 0xF) | (self.background & 1) << 4
        for step, element in enumerate(self.program):
            words[f'mbist_elem{step}'] = element.word()
        return words

    @classmethod
    def from_words(cls, words):
        cfg = words['cfg_mbist']
        march = words['mbist_march']
        return cls(
            enable=cfg & 0xF,
            stop_on_fail=bool((cfg >> 4) & 1),
            seg_words=(cfg >> 8) & 0x1FFF,
            memories=[Descriptor.from_word(words[f'mbist_mem{memory}']) for memory in range(MEMORIES)],
            elements=march & 0xF,
            background=(march >> 4) & 1,
            program=[Element.from_word(words[f'mbist_elem{step}']) for step in range(MAX_ELEMENTS)],
        )

    def with_program(self, elements, background=None):
        """Copy running the given elements, the unused registers cleared."""
        elements = list(elements)
        program = elements + [Element()] * (MAX_ELEMENTS - len(elements))
        return replace(self, elements=len(elements), program=program,
                       background=self.background if background is None else background)

    def enabled(self):
        return [memory for memory in range(MEMORIES) if (self.enable >> memory) & 1]

    def steps(self):
        return self.program[:self.elements]

    def ops_total(self):
        return sum(element.count for element in self.steps())

    def flat_program(self):
        return [code for element in self.steps() for code in element.operations()]


def address_bits(words):
    """A_m: the smallest A with 2^A at or above the word count."""
    return (words - 1).bit_length() if words > 1 else 0


def is_power_of_two(value):
    return value > 0 and value & (value - 1) == 0


def seg_words_valid(mbist):
    return is_power_of_two(mbist.seg_words) and mbist.seg_words <= MAX_WORDS


def is_keyon(session, op):
    return op == wm.OP_RUN and session.mode == wm.MODE_KEYON


def segment_counts(mbist):
    """S_m of every enabled memory, from the field values whether or not they are valid."""
    seg = mbist.seg_words
    return {memory: -(-mbist.memories[memory].words // seg) for memory in mbist.enabled()}


def segment_count(mbist):
    return sum(segment_counts(mbist).values())


def mbist_segs(mbist):
    """STATUS.MBIST_SEGS of the configuration."""
    if not mbist.enable:
        return 0
    if not seg_words_valid(mbist):
        return SEGS_SATURATED
    return min(segment_count(mbist), SEGS_SATURATED)


Segment = namedtuple('Segment', 'index memory base bound')


def segments(mbist):
    """Segments 0 to S-1: memory and addresses base to bound-1."""
    found = []
    for memory, count in segment_counts(mbist).items():
        words = mbist.memories[memory].words
        for part in range(count):
            base = part * mbist.seg_words
            found.append(Segment(len(found), memory, base, min(base + mbist.seg_words, words)))
    return found


def segment_for_slice(mbist, slice_index):
    table = segments(mbist)
    return table[slice_index % len(table)]


# fit rules

def slice_edges(session):
    return (session.pats + 1) * session.chain_len


def march_item_edges(mbist, memory, words):
    return 1 + words * mbist.ops_total() + mbist.memories[memory].latency


def address_item_edges(mbist, memory):
    descriptor = mbist.memories[memory]
    return 1 + 4 * address_bits(descriptor.words) + descriptor.latency


def keyon_edges(mbist):
    return sum(march_item_edges(mbist, memory, mbist.memories[memory].words) for memory in mbist.enabled())


def one_slice_edges(mbist):
    """The one-slice fit count: every address-line test and the longest segment item."""
    enabled = mbist.enabled()
    if not enabled:
        return 0
    tests = sum(address_item_edges(mbist, memory) for memory in enabled)
    longest = max(march_item_edges(mbist, memory, min(mbist.seg_words, mbist.memories[memory].words))
                  for memory in enabled)
    return tests + longest


def read_rule_errors(mbist):
    errors = []
    last = None
    for position, code in enumerate(mbist.flat_program()):
        if code >= W0:
            last = code - W0
        elif last is None:
            errors.append(f'program operation {position} ({OP_NAMES[code]}) reads before any write')
        elif last != code:
            errors.append(f'program operation {position} ({OP_NAMES[code]}) follows w{last}')
    return errors


def mbist_errors(mbist, session, op=wm.OP_RUN):
    """Reasons for which RUN or RUN_SLICE refuse the memory test configuration with ERR = CFG."""
    if not mbist.enable or op not in (wm.OP_RUN, wm.OP_RUN_SLICE):
        return []
    errors = []
    if not seg_words_valid(mbist):
        errors.append(f'seg_words {mbist.seg_words}')
    for memory in mbist.enabled():
        descriptor = mbist.memories[memory]
        if not 1 <= descriptor.words <= MAX_WORDS:
            errors.append(f'memory {memory} words {descriptor.words}')
        if not 1 <= descriptor.width <= MAX_WIDTH:
            errors.append(f'memory {memory} width {descriptor.width}')
        if descriptor.latency not in (1, 2):
            errors.append(f'memory {memory} latency {descriptor.latency}')
    if not 1 <= mbist.elements <= MAX_ELEMENTS:
        errors.append(f'elements {mbist.elements}')
    else:
        for step, element in enumerate(mbist.steps()):
            if not 1 <= element.count <= MAX_OPS:
                errors.append(f'element {step} ops {element.count}')
    if errors:
        return errors

    errors += read_rule_errors(mbist)
    if is_keyon(session, op):
        need = keyon_edges(mbist)
        have = session.slices * slice_edges(session)
        if need > have:
            errors.append(f'keyon needs {need} operation edges, {session.slices} slices give {have}')
    else:
        count = segment_count(mbist)
        if count > MAX_SEGMENTS:
            errors.append(f'{count} segments')
        need = one_slice_edges(mbist)
        if need > slice_edges(session):
            errors.append(f'one slice needs {need} operation edges of {slice_edges(session)}')
    return errors


def config_errors(session, mbist, op=wm.OP_RUN):
    return wm.config_errors(session, op) + mbist_errors(mbist, session, op)


def refusal(session, mbist, op=wm.OP_RUN):
    return wm.ERR_CFG if config_errors(session, mbist, op) else wm.ERR_NONE


def segment_index_by_subtraction(slice_index, count):
    """i mod S by conditional subtraction of 16S, 8S, 4S, 2S and S, for i below 32."""
    rest = slice_index
    for shift in (4, 3, 2, 1, 0):
        if rest >= count << shift:
            rest -= count << shift
    return rest


# memory faults, each on one memory and named by physical word address and bit

@dataclass(frozen=True)
class StuckAt:
    memory: int
    address: int
    bit: int
    value: int


@dataclass(frozen=True)
class Transition:
    """rising: the cell cannot rise from 0 to 1, otherwise it cannot fall."""
    memory: int
    address: int
    bit: int
    rising: bool


@dataclass(frozen=True)
class Coupling:
    """Inversion and idempotent: a write that moves the aggressor cell in the direction of rising
    flips the victim or forces it to value. State: while the aggressor holds state, every write
    leaves the victim at value."""
    memory: int
    aggressor: tuple
    victim: tuple
    kind: str = 'inversion'
    rising: bool = True
    value: int = 1
    state: int = 1


@dataclass(frozen=True)
class AddressBit:
    memory: int
    bit: int
    value: int


@dataclass(frozen=True)
class ReadStageStuck:
    """A bit of the second read stage of a latency-2 memory."""
    memory: int
    bit: int
    value: int


@dataclass(frozen=True)
class ReadStageHold:
    """The second read stage of a latency-2 memory keeps its old word at capture pulses."""
    memory: int


class MemoryModel:
    def __init__(self, descriptor, faults=(), initial=0):
        self.descriptor = descriptor
        self.latency = descriptor.latency
        self.mask = descriptor.mask()
        rows = max(descriptor.words, 1 << address_bits(descriptor.words))
        if isinstance(initial, int):
            self.cells = [initial & self.mask] * rows
        else:
            values = [int(value) & self.mask for value in initial]
            self.cells = values[:rows] + [0] * (rows - len(values))
        self.stuck = {}
        self.transitions = {}
        self.couplings = {}
        self.states = []
        self.address_faults = []
        self.stage_stuck = []
        self.hold = False
        for fault in faults:
            self.add(fault)
        self.stages = [0, 0]

    def add(self, fault):
        if isinstance(fault, StuckAt):
            self.stuck.setdefault(fault.address, []).append(fault)
        elif isinstance(fault, Transition):
            self.transitions.setdefault(fault.address, []).append(fault)
        elif isinstance(fault, Coupling):
            if fault.kind == 'state':
                self.states.append(fault)
            elif fault.kind in ('inversion', 'idempotent'):
                self.couplings.setdefault(fault.aggressor[0], []).append(fault)
            else:
                raise ValueError(f'coupling kind {fault.kind}')
        elif isinstance(fault, AddressBit):
            self.address_faults.append(fault)
        elif isinstance(fault, (ReadStageStuck, ReadStageHold)):
            if self.latency != 2:
                raise ValueError(f'{fault} needs a latency-2 memory')
            if isinstance(fault, ReadStageHold):
                self.hold = True
            else:
                self.stage_stuck.append(fault)
        else:
            raise ValueError(f'fault {fault}')

    def row(self, address):
        for fault in self.address_faults:
            address = address | 1 << fault.bit if fault.value else address & ~(1 << fault.bit)
        return address

    def forced(self, row, value):
        for fault in self.stuck.get(row, ()):
            value = value | 1 << fault.bit if fault.value else value & ~(1 << fault.bit)
        return value

    def set_cell(self, cell, value):
        row, bit = cell
        word = self.cells[row] & ~(1 << bit) | (value & 1) << bit
        self.cells[row] = self.forced(row, word)

    def cell(self, cell):
        return (self.forced(cell[0], self.cells[cell[0]]) >> cell[1]) & 1

    def load(self, row):
        return self.forced(row, self.cells[row])

    def store(self, row, data):
        old = self.load(row)
        new = data & self.mask
        for fault in self.transitions.get(row, ()):
            before = (old >> fault.bit) & 1
            after = (new >> fault.bit) & 1
            if fault.rising and not before and after:
                new &= ~(1 << fault.bit)
            elif not fault.rising and before and not after:
                new |= 1 << fault.bit
        new = self.forced(row, new)
        self.cells[row] = new
        for fault in self.couplings.get(row, ()):
            bit = fault.aggressor[1]
            before = (old >> bit) & 1
            after = (new >> bit) & 1
            if before != after and after == int(fault.rising):
                value = self.cell(fault.victim) ^ 1 if fault.kind == 'inversion' else fault.value
                self.set_cell(fault.victim, value)
        for fault in self.states:
            if self.cell(fault.aggressor) == fault.state:
                self.set_cell(fault.victim, fault.value)

    def read(self, address):
        return self.load(self.row(address))

    def write(self, address, data):
        self.store(self.row(address), data)

    def clock(self, capture, we, re, address, wdata):
        """One clock edge of a selected memory; returns dom_mb_rdata as sampled at this edge."""
        port = self.stages[self.latency - 1]
        for fault in self.stage_stuck:
            port = port | 1 << fault.bit if fault.value else port & ~(1 << fault.bit)
        if self.latency == 2 and not (capture and self.hold):
            self.stages[1] = self.stages[0]
        if re:
            self.stages[0] = self.read(address)
        if we:
            self.write(address, wdata)
        return port


# operations and items

@dataclass
class Operation:
    memory: int
    address_test: bool
    step: int
    index: int
    write: bool
    address: int
    data: int
    edge: int = 0

    def name(self):
        if self.address_test:
            return ('w', 'w', 'r', 'r')[self.index]
        return ('r', 'w')[self.write]


@dataclass
class Item:
    memory: int
    address_test: bool
    operations: list
    latency: int
    start: int = 0

    def length(self):
        return 1 + len(self.operations) + self.latency

    def end(self):
        return self.start + self.length() - 1


def background(mbist, width, address):
    if mbist.background == SOLID:
        return 0
    return sum(((address + bit) & 1) << bit for bit in range(width))


def march_operations(mbist, memory, base, bound):
    descriptor = mbist.memories[memory]
    mask = descriptor.mask()
    operations = []
    for step, element in enumerate(mbist.steps()):
        addresses = range(base, bound) if element.order == UP else range(bound - 1, base - 1, -1)
        codes = element.operations()
        for address in addresses:
            word = background(mbist, descriptor.width, address)
            for index, code in enumerate(codes):
                data = word if code in (R0, W0) else word ^ mask
                operations.append(Operation(memory, False, step, index, code >= W0, address, data))
    return operations


def address_operations(mbist, memory):
    mask = mbist.memories[memory].mask()
    operations = []
    for bit in range(address_bits(mbist.memories[memory].words)):
        far = 1 << bit
        operations += [
            Operation(memory, True, bit, ALT_WRITE_ZERO, True, 0, 0),
            Operation(memory, True, bit, ALT_WRITE_ONES, True, far, mask),
            Operation(memory, True, bit, ALT_READ_ZERO, False, 0, 0),
            Operation(memory, True, bit, ALT_READ_ONES, False, far, mask),
        ]
    return operations


def session_items(mbist, session, op=wm.OP_RUN, slice_index=0):
    """Items of a session in order, with the operation edge of every operation."""
    items = []
    if is_keyon(session, op):
        for memory in mbist.enabled():
            words = mbist.memories[memory].words
            items.append(Item(memory, False, march_operations(mbist, memory, 0, words),
                              mbist.memories[memory].latency))
    elif mbist.enable:
        for memory in mbist.enabled():
            items.append(Item(memory, True, address_operations(mbist, memory), mbist.memories[memory].latency))
        segment = segment_for_slice(mbist, slice_index)
        items.append(Item(segment.memory, False, march_operations(mbist, segment.memory, segment.base, segment.bound),
                          mbist.memories[segment.memory].latency))
    start = 1
    for item in items:
        item.start = start
        for offset, operation in enumerate(item.operations):
            operation.edge = start + 1 + offset
        start += item.length()
    return items


# session timeline: clk_sys edges from edge 0, times in half periods (rising edge e at 2e,
# the falling edge half a period before it at 2e - 1)

ClockEdge = namedtuple('ClockEdge', 'time edge op_edge position')


class Timeline:
    def __init__(self, session):
        self.session = session
        self.chain_len = session.chain_len
        self.pats = session.pats
        self.window = session.capture.window()
        self.per_slice = slice_edges(session)
        self.length = wm.slice_length(session)
        self.pulses = []
        for group in range(wm.GROUPS):
            if (session.capture.group_mask >> group) & 1:
                self.pulses.append(())
            elif session.capture.launch:
                self.pulses.append((1,))
            else:
                train = session.capture.schedule()
                self.pulses.append(tuple(wm.SE_SETTLE + 1 + cycle for cycle, groups in enumerate(train)
                                         if group in groups))

    def load(self, position):
        return wm.K_ENTER + position * self.length

    def shift_edge(self, op_edge):
        """Slice position, window, cycle and clk_sys edge of operation edge j."""
        position, rest = divmod(op_edge - 1, self.per_slice)
        window, cycle = divmod(rest, self.chain_len)
        edge = self.load(position) + window * (self.chain_len + self.window) + cycle + 1
        return position, window, cycle, edge

    def falling(self, group):
        return (self.session.phase >> group) & 1

    def clock_edges(self, group, first, last):
        """Clock edges of a memory in the group from operation edge first to last, with the capture
        pulses between them."""
        falling = self.falling(group)
        pulses = self.pulses[group]
        position, window, cycle, edge = self.shift_edge(first)
        for op_edge in range(first, last + 1):
            yield ClockEdge(2 * edge - falling, edge, op_edge, position)
            if op_edge == last:
                break
            if cycle < self.chain_len - 1:
                cycle += 1
                edge += 1
            elif window < self.pats:
                for offset in pulses:
                    yield ClockEdge(2 * (edge + offset), edge + offset, None, position)
                window += 1
                cycle = 0
                edge += self.window + 1
            else:
                position += 1
                window = 0
                cycle = 0
                edge = self.load(position) + 1


# session results

@dataclass
class Compare:
    operation: Operation
    time: int
    edge: int
    op_edge: int
    position: int
    slice_index: int
    data: int
    fail_bits: int

    def falling(self):
        return self.time % 2 == 1

    def deadline(self):
        """Last rising clk_sys edge by which the failure must be set: the eighth after the compare."""
        return self.edge + FAIL_LIMIT - (1 if self.falling() else 0)


@dataclass
class BusSample:
    """What a memory samples at one of its clock edges. wdata None: not given by the specification
    (a read). held: dom_mb_addr and dom_mb_wdata as at the item's last operation edge."""
    time: int
    edge: int
    op_edge: int
    memory: int
    sel: int
    we: int
    re: int
    addr: int
    wdata: int
    held: bool = False


def status0_word(compare):
    if compare is None:
        return 0
    operation = compare.operation
    return (1 | int(operation.address_test) << 2 | (operation.memory & 3) << 3 | (operation.step & 0xF) << 5
            | (operation.index & 3) << 9 | (operation.address & 0xFFF) << 11 | (compare.slice_index & 0x1F) << 23)


def status2_word(issued, complete, operation, segment):
    word = int(complete) << 1 | (segment & 0x1F) << 23
    if issued:
        word |= (1 | int(operation.address_test) << 2 | (operation.memory & 3) << 3 | (operation.step & 0xF) << 5
                 | (operation.index & 3) << 9 | (operation.address & 0xFFF) << 11)
    return word


@dataclass
class SessionResult:
    refused: list = field(default_factory=list)
    keyon: bool = False
    slice_indices: list = field(default_factory=list)
    items: list = field(default_factory=list)
    issued: list = field(default_factory=list)
    compares: list = field(default_factory=list)
    uncompared: list = field(default_factory=list)
    first_failure: Compare = None
    failed_slices: dict = field(default_factory=dict)
    slices_run: list = field(default_factory=list)
    x0: int = 0
    undisturbed_x0: int = 0
    predict: int = 0
    complete: bool = False
    segment: int = 0
    segs: int = 0
    bus: list = None

    def err(self):
        return wm.ERR_CFG if self.refused else wm.ERR_NONE

    def mbist_fail(self):
        return self.first_failure is not None

    def fail_map(self):
        return sum(1 << index for index in self.failed_slices)

    def fault_det_by(self):
        return None if self.first_failure is None else self.first_failure.deadline()

    def status_bits(self):
        return int(self.mbist_fail()) * STATUS_MBIST_FAIL | self.segs << STATUS_SEGS_SHIFT

    def status0(self):
        return status0_word(self.first_failure)

    def status1(self):
        return 0 if self.first_failure is None else self.first_failure.fail_bits

    def status2(self):
        last = self.issued[-1] if self.issued else None
        return status2_word(bool(self.issued), self.complete, last, self.segment)

    def stopped(self):
        return self.x0 < self.undisturbed_x0

    def passed(self, logic_fail=()):
        """STATUS.PASS: every slice ran, none mismatched and no compare failed."""
        return not self.refused and not self.stopped() and not self.failed_slices and not logic_fail


def memory_models(mbist, faults=(), initial=0):
    models = {}
    for memory in mbist.enabled():
        own = [fault for fault in faults if fault.memory == memory]
        start = initial.get(memory, 0) if isinstance(initial, dict) else initial
        models[memory] = MemoryModel(mbist.memories[memory], own, start)
    return models


def run_session(mbist, session, op=wm.OP_RUN, slice_index=0, faults=(), initial=0, abort=None, logic_fail=(),
                trace=False):
    """The memory test of an LBIST session edge by edge.

    abort is edge a of an ABORT, QACTIVE or watchdog abort taken in the enter or the slices.
    logic_fail holds the slice indices whose logic signature mismatched, which end a KEYON session
    under CFG_SESSION.STOP_ON_FAIL. initial is the content of every memory before the session, a
    word or a list of words, or a dict of them by memory.
    """
    if op not in (wm.OP_RUN, wm.OP_RUN_SLICE):
        raise ValueError(f'command {op} runs no memory test')
    errors = config_errors(session, mbist, op)
    if errors:
        return SessionResult(refused=errors)
    keyon = is_keyon(session, op)
    indices = list(range(session.slices)) if keyon else [slice_index]
    timeline = Timeline(session)
    undisturbed = timeline.load(len(indices))
    x0 = undisturbed
    last_position = len(indices) - 1
    if keyon and session.stop_on_fail:
        for position, index in enumerate(indices):
            if index in logic_fail and position < last_position:
                x0 = timeline.load(position + 1)
                break
    if abort is not None and abort >= 2:
        x0 = min(x0, abort + 2)

    result = SessionResult(keyon=keyon, slice_indices=indices, undisturbed_x0=undisturbed, segs=mbist_segs(mbist),
                           bus=[] if trace else None)
    if mbist.enable and not keyon:
        result.segment = segment_for_slice(mbist, slice_index).index
    items = session_items(mbist, session, op, slice_index)
    result.items = items
    models = memory_models(mbist, faults, initial)

    ended = True
    for item in items:
        if not ended:
            break
        model = models[item.memory]
        descriptor = mbist.memories[item.memory]
        group = descriptor.group
        first_op = item.start + 1
        last_op = item.start + len(item.operations)
        selected = False
        count = 0
        pending = deque()
        addr = 0
        wdata = 0
        for clock in timeline.clock_edges(group, item.start, item.end()):
            if clock.edge >= x0:
                ended = False
                break
            if not selected and (clock.op_edge is None or clock.op_edge == item.start):
                # the select edge and pulses before the first operation edge find the memory deselected
                if trace:
                    result.bus.append(BusSample(clock.time, clock.edge, clock.op_edge, item.memory, 0, 0, 0, 0, 0))
                continue
            selected = True
            operation = None
            if clock.op_edge is not None and first_op <= clock.op_edge <= last_op:
                operation = item.operations[clock.op_edge - first_op]
            we = int(operation is not None and operation.write)
            re = int(operation is not None and not operation.write)
            if operation is not None:
                addr = operation.address
                wdata = operation.data if operation.write else None
                result.issued.append(operation)
            if trace:
                result.bus.append(BusSample(clock.time, clock.edge, clock.op_edge, item.memory, 1 << item.memory, we,
                                            re, addr, wdata, operation is None))
            port = model.clock(clock.op_edge is None, we, re, addr, wdata or 0)
            if pending and pending[0][0] == count:
                _, read = pending.popleft()
                compare = Compare(read, clock.time, clock.edge, clock.op_edge, clock.position,
                                  indices[clock.position], port, (port ^ read.data) & descriptor.mask())
                result.compares.append(compare)
                if compare.fail_bits:
                    if result.first_failure is None:
                        result.first_failure = compare
                    result.failed_slices.setdefault(compare.slice_index, compare)
                    if keyon and mbist.stop_on_fail and clock.position < last_position:
                        x0 = min(x0, timeline.load(clock.position + 1))
            if re:
                pending.append((count + descriptor.latency, operation))
            count += 1
        result.uncompared += [read for _, read in pending]

    result.complete = bool(items) and ended and not result.uncompared
    result.x0 = x0
    result.slices_run = [index for position, index in enumerate(indices) if timeline.load(position) < x0]
    result.predict = x0 + wm.K_EXIT_FIXED + session.reset_hold
    return result


def complete_window(session, result):
    """First and last edge of the span in which MBIST_STATUS2.COMPLETE of a completing session may
    rise, as (first, last), or None. It is clear before the shift edge of the last tail edge of the
    last item and set from the rising edge by which the session's last compare must have set its
    failure (Compare.deadline), because COMPLETE needs every read compared and the specification
    gives it no latency of its own."""
    if not result.complete:
        return None
    timeline = Timeline(session)
    first = timeline.shift_edge(result.items[-1].end())[3]
    last = max([first] + [compare.deadline() for compare in result.compares])
    return first, last


def progress(session, result):
    """MBIST_STATUS2 as a read completing at each rising clk_sys edge 0 to x0 of the session returns
    it, as (edge, word). A read at edge e shows every operation issued at an operation edge of shift
    edge e or earlier, the falling edge half a period before e included. COMPLETE is set from the
    last edge of complete_window, and SEGMENT holds from the accept on."""
    if result.refused:
        return []
    timeline = Timeline(session)
    issued = [(timeline.shift_edge(operation.edge)[3], operation) for operation in result.issued]
    window = complete_window(session, result)
    words = []
    position = 0
    last = None
    for edge in range(result.x0 + 1):
        while position < len(issued) and issued[position][0] <= edge:
            last = issued[position][1]
            position += 1
        complete = window is not None and window[1] <= edge
        words.append((edge, status2_word(last is not None, complete, last, result.segment)))
    return words


def select_samples(mbist, session, result, memory):
    """dom_mb_sel[m] as memory m samples it at every clock edge of the session's slices before x0."""
    timeline = Timeline(session)
    spans = [(item.start + 1, item.end()) for item in result.items if item.memory == memory]
    group = mbist.memories[memory].group
    last = len(result.slice_indices) * slice_edges(session)
    samples = []
    previous = 0
    for clock in timeline.clock_edges(group, 1, last):
        if clock.edge >= result.x0:
            break
        if clock.op_edge is not None:
            previous = clock.op_edge
            inside = any(first <= clock.op_edge <= end for first, end in spans)
        else:
            # a capture pulse lies inside an item when the operation edges on both sides do
            inside = any(first <= previous < end for first, end in spans)
        samples.append((clock.time, clock.edge, clock.op_edge, int(inside)))
    return samples


def content_independent(mbist, session, op=wm.OP_RUN, slice_index=0, faults=(), seed=1):
    """Whether the first failure is the same from zeros, ones and random memory contents."""
    rng = np.random.default_rng(seed)
    starts = [0, (1 << DATA_WIDTH) - 1,
              {memory: rng.integers(0, 1 << DATA_WIDTH, 1 << ADDRESS_WIDTH).tolist() for memory in range(MEMORIES)}]
    outcomes = set()
    for start in starts:
        result = run_session(mbist, session, op, slice_index, faults, start)
        first = result.first_failure
        outcomes.add(None if first is None else (result.status0(), result.status1()))
    return len(outcomes) == 1
