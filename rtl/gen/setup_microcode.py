#!/usr/bin/env python3
"""Writes rtl/atw_setup_math_rom.v, the microprogram of the setup arithmetic.

The band and tile programs are listed as dataflow, scheduled for the latencies
of the setup-float units, given registers, and replayed symbolically before
the table is written, so a schedule that reads a value too early or too late
is refused. Usage: setup_microcode.py OUTPUT.v
"""
import sys

# Cycles from issue until a dependent row may issue
L = {'MUL': 6, 'ADD': 7, 'SUB': 7, 'NEGC': 7, 'LOAD': 7, 'EMAX': 1, 'GI': 4}
NREG = 64

PERSIST = (['B%d%d' % (r, c) for r in range(3) for c in range(3)] +
           ['P%d%d' % (r, c) for r in range(3) for c in range(3)] +
           ['AT0', 'AT1', 'AT2', 'Y0'])
GT = ['GT%d%d' % (r, c) for r in range(3) for c in range(3)]


class Prog:
    def __init__(self):
        self.ops = []  # (op, dst, srcs, extra)

    def op(self, op, dst, *srcs, raw=None, slot=None):
        self.ops.append(dict(op=op, dst=dst, srcs=list(srcs), raw=raw, slot=slot))
        return dst

    def dot3(self, dst, xs, ys):
        p = [self.op('MUL', '%s_p%d' % (dst, i), xs[i], ys[i]) for i in range(3)]
        s = self.op('ADD', dst + '_s', p[0], p[1])
        return self.op('ADD', dst, s, p[2])


def band_program():
    p = Prog()
    for r in range(3):
        for c in range(3):
            p.op('LOAD', 'A%d%d' % (r, c), raw='A%d%d' % (r, c))
            p.op('LOAD', 'B%d%d' % (r, c), raw='B%d%d' % (r, c))
    for name in ['T0', 'T1', 'T2', 'QW', 'QX', 'QY', 'QZ', 'QX2', 'QY2', 'QZ2', 'ONE', 'Y0']:
        p.op('LOAD', name, raw=name)
    p.op('MUL', 'XX2', 'QX2', 'QX')
    p.op('MUL', 'YY2', 'QY2', 'QY')
    p.op('MUL', 'ZZ2', 'QZ2', 'QZ')
    p.op('MUL', 'XY2', 'QX2', 'QY')
    p.op('MUL', 'WZ2', 'QW', 'QZ2')
    p.op('MUL', 'XZ2', 'QX2', 'QZ')
    p.op('MUL', 'WY2', 'QW', 'QY2')
    p.op('MUL', 'YZ2', 'QY2', 'QZ')
    p.op('MUL', 'WX2', 'QW', 'QX2')
    p.op('SUB', 'R00', 'ONE', p.op('ADD', 'S00', 'YY2', 'ZZ2'))
    p.op('SUB', 'R01', 'XY2', 'WZ2')
    p.op('ADD', 'R02', 'XZ2', 'WY2')
    p.op('ADD', 'R10', 'XY2', 'WZ2')
    p.op('SUB', 'R11', 'ONE', p.op('ADD', 'S11', 'XX2', 'ZZ2'))
    p.op('SUB', 'R12', 'YZ2', 'WX2')
    p.op('SUB', 'R20', 'XZ2', 'WY2')
    p.op('ADD', 'R21', 'YZ2', 'WX2')
    p.op('SUB', 'R22', 'ONE', p.op('ADD', 'S22', 'XX2', 'YY2'))
    for r in range(3):
        p.dot3('AT%d' % r, ['A%d%d' % (r, i) for i in range(3)], ['T0', 'T1', 'T2'])
    for r in range(3):
        for c in range(3):
            p.dot3('M%d%d' % (r, c), ['A%d%d' % (r, i) for i in range(3)],
                   ['R%d%d' % (i, c) for i in range(3)])
    for r in range(3):
        for c in range(3):
            p.dot3('P%d%d' % (r, c), ['M%d%d' % (r, i) for i in range(3)],
                   ['B%d%d' % (i, c) for i in range(3)])
    return p


CT = {'00': ('11', '22', '12', '21'), '01': ('02', '21', '01', '22'), '02': ('01', '12', '02', '11'),
      '10': ('12', '20', '10', '22'), '11': ('00', '22', '02', '20'), '12': ('02', '10', '00', '12'),
      '20': ('10', '21', '11', '20'), '21': ('01', '20', '00', '21'), '22': ('00', '11', '01', '10')}


def tile_program():
    p = Prog()
    for name in ['N0', 'N1', 'N2', 'RHO', 'X0']:
        p.op('LOAD', name, raw=name)
    for c in range(3):
        p.dot3('NB%d' % c, ['N0', 'N1', 'N2'], ['B%d%d' % (i, c) for i in range(3)])
        p.op('MUL', 'K%d' % c, 'RHO', 'NB%d' % c)
    for r in range(3):
        for c in range(3):
            m = p.op('MUL', 'AK%d%d' % (r, c), 'AT%d' % r, 'K%d' % c)
            p.op('SUB', 'H%d%d' % (r, c), 'P%d%d' % (r, c), m)
    for e, (a, b, c, d) in CT.items():
        m1 = p.op('MUL', 'CP%s' % e, 'H' + a, 'H' + b)
        m2 = p.op('MUL', 'CQ%s' % e, 'H' + c, 'H' + d)
        p.op('SUB', 'C' + e, m1, m2)
    m0 = p.op('MUL', 'DP0', 'H00', 'C00')
    m1 = p.op('MUL', 'DP1', 'H01', 'C10')
    m2 = p.op('MUL', 'DP2', 'H02', 'C20')
    p.op('ADD', 'DET', p.op('ADD', 'DS', m0, m1), m2)
    for r in range(3):
        p.op('NEGC', 'GT%d0' % r, 'DET', 'C%d0' % r)
        p.op('NEGC', 'GT%d1' % r, 'DET', 'C%d1' % r)
        p.op('NEGC', 'G%d2' % r, 'DET', 'C%d2' % r)
    for r in range(3):
        a = p.op('MUL', 'GX%d' % r, 'GT%d0' % r, 'X0')
        b = p.op('MUL', 'GY%d' % r, 'GT%d1' % r, 'Y0')
        p.op('ADD', 'GT%d2' % r, p.op('ADD', 'GS%d' % r, a, b), 'G%d2' % r)
    p.op('EMAX', None, *GT)
    for i, g in enumerate(GT):
        p.op('GI', None, g, slot=i)
    return p


def schedule(prog, external):
    ops = prog.ops
    producer = {}
    for i, o in enumerate(ops):
        if o['dst']:
            assert o['dst'] not in producer, o['dst']
            producer[o['dst']] = i
    preds = []
    for i, o in enumerate(ops):
        ps = []
        for s in o['srcs']:
            if s in producer:
                ps.append(producer[s])
            else:
                assert s in external, s
        if o['op'] == 'GI':
            ps += [j for j, q in enumerate(ops) if q['op'] == 'EMAX']
        preds.append(ps)
    succs = [[] for _ in ops]
    for i, ps in enumerate(preds):
        for j in ps:
            succs[j].append(i)
    prio = [0] * len(ops)
    for i in reversed(range(len(ops))):
        prio[i] = L[ops[i]['op']] + max([prio[s] for s in succs[i]] + [0])
    t_issue = [None] * len(ops)
    t = 0
    done = 0
    while done < len(ops):
        ready = [i for i in range(len(ops)) if t_issue[i] is None and
                 all(t_issue[j] is not None and t_issue[j] + L[ops[j]['op']] <= t for j in preds[i])]
        if ready:
            i = max(ready, key=lambda k: (prio[k], -k))
            t_issue[i] = t
            done += 1
        t += 1
    end = max(t_issue[i] + L[ops[i]['op']] for i in range(len(ops)))
    return t_issue, end


def allocate(prog, t_issue, fixed, start_busy):
    ops = prog.ops
    # value -> (write edge cycle, last read cycle)
    wr = {}
    last = {}
    for i, o in enumerate(ops):
        if o['dst']:
            wr[o['dst']] = t_issue[i] + L[o['op']] - 1
        for s in o['srcs']:
            last[s] = max(last.get(s, -1), t_issue[i])
    assign = {}
    busy = {r: list(iv) for r, iv in start_busy.items()}
    for v in sorted(wr, key=lambda v: wr[v]):
        if v in fixed:
            assign[v] = fixed[v]
            busy.setdefault(fixed[v], []).append((wr[v], last.get(v, 10**9)))
    for v in sorted(wr, key=lambda v: wr[v]):
        if v in fixed:
            continue
        assert v in last, 'unread ' + v
        w, r = wr[v], last[v]
        for reg in range(len(PERSIST) + len(GT), NREG):
            if all(not (w < r2 and w2 < r) for (w2, r2) in busy.get(reg, [])):
                assign[v] = reg
                busy.setdefault(reg, []).append((w, r))
                break
        else:
            sys.exit('out of registers at ' + v)
    # check write ordering per register: writes sorted, each after previous last read
    for reg, ivs in busy.items():
        ivs = sorted(ivs)
        for (w1, r1), (w2, r2) in zip(ivs, ivs[1:]):
            assert w2 >= r1, (reg, ivs)
    return assign, max(assign.values())


PRETTY = {'QX2': '2 qx', 'QY2': '2 qy', 'QZ2': '2 qz', 'QW': 'qw', 'QX': 'qx', 'QY': 'qy', 'QZ': 'qz',
          'ONE': 'one', 'XX2': '2 xx', 'YY2': '2 yy', 'ZZ2': '2 zz', 'XY2': '2 xy', 'WZ2': '2 wz',
          'XZ2': '2 xz', 'WY2': '2 wy', 'YZ2': '2 yz', 'WX2': '2 wx', 'S00': '2 (yy + zz)',
          'S11': '2 (xx + zz)', 'S22': '2 (xx + yy)', 'RHO': 'rho', 'DS': 'det partial', 'DET': 'det'}


def label(o):
    if o['op'] == 'GI':
        return 'Gi' + o['srcs'][0][2:]
    if o['op'] == 'EMAX':
        return 'emax'
    d = o['dst']
    if d in PRETTY:
        return PRETTY[d]
    if '_p' in d:
        return ' '.join(o['srcs'])
    if d.endswith('_s'):
        return d[:-2] + ' partial'
    if d.startswith('CP') or d.startswith('CQ'):
        return ' '.join(o['srcs'])
    if d.startswith('DP') or d.startswith('GX') or d.startswith('GY') or d.startswith('AK'):
        return ' '.join(o['srcs'])
    if d.startswith('GS'):
        return 'GT%s2 partial' % d[2]
    if d.startswith('AT'):
        return 'a' + d[2]
    if d.startswith('K'):
        return 'k' + d[1]
    if d.startswith('NB'):
        return 'nb' + d[2]
    return d


def rname(v, assign, fixed):
    r = assign[v] if v in assign else fixed[v]
    inv = {i: n for n, i in fixed.items()}
    return 'REG_' + inv[r] if r in inv else 'REG_T%02d' % (r - len(fixed))




def rows_of(prog, issue, end, assign, fixed, drain):
    """Rows of one program in issue order, with the wait after each row."""
    order = sorted(range(len(prog.ops)), key=lambda i: issue[i])
    rows = []
    for n, i in enumerate(order):
        o = prog.ops[i]
        op = o['op']
        if op == 'LOAD':
            fields = ('OP_LOAD', rname(o['dst'], assign, fixed), 'RAW_' + o['raw'], 'REG_NONE')
        elif op in ('MUL', 'ADD', 'SUB', 'NEGC'):
            fields = ('OP_' + op, rname(o['dst'], assign, fixed), rname(o['srcs'][0], assign, fixed),
                      rname(o['srcs'][1], assign, fixed))
        elif op == 'EMAX':
            fields = ('OP_EMAX', 'REG_NONE', 'REG_NONE', 'REG_NONE')
        else:
            fields = ('OP_GI', 'SLOT_%d' % o['slot'], rname(o['srcs'][0], assign, fixed), 'REG_NONE')
        if n + 1 < len(order):
            wait = issue[order[n + 1]] - issue[i] - 1
        else:
            wait = (end - issue[i] - 1) if drain else L['GI'] - 1
        rows.append((fields + (label(o),), wait))
    if not drain:
        rows.append((('OP_DONE', 'REG_NONE', 'REG_NONE', 'REG_NONE', ''), 0))
    return rows


def split_waits(rows):
    """The wait field is four bits, so longer waits become trailing NOP rows."""
    out = []
    for fields, wait in rows:
        while wait > 15:
            out.append((fields, 15))
            fields = ('OP_NOP', 'REG_NONE', 'REG_NONE', 'REG_NONE', '')
            wait -= 16
        out.append((fields, wait))
    return out


def replay(rows, start, regs):
    """Runs the table from row start with symbolic values and the unit latencies."""
    pending = {}
    t = 0
    pc = start
    emax = None
    gi = {}
    while True:
        for cycle in sorted(k for k in pending if k <= t - 1):
            for reg, value in pending.pop(cycle):
                regs[reg] = value
        (op, dst, a, b, _), wait = rows[pc]

        def read(name):
            return regs.get(name, ('undefined', name))

        if op == 'OP_LOAD':
            pending.setdefault(t + L['LOAD'] - 1, []).append((dst, ('raw', a[4:])))
        elif op in ('OP_MUL', 'OP_ADD', 'OP_SUB', 'OP_NEGC'):
            kind = op[3:]
            pending.setdefault(t + L[kind] - 1, []).append((dst, (kind, read(a), read(b))))
        elif op == 'OP_EMAX':
            emax = tuple(read('REG_' + g) for g in GT)
        elif op == 'OP_GI':
            gi[int(dst[5:])] = (read(a), emax)
        elif op == 'OP_DONE':
            if pending and max(pending) >= t:
                sys.exit('microcode: a write lands after the program ends')
            return regs, gi
        t += 1 + wait
        pc += 1


def dataflow(prog, external):
    """Symbolic value of every result of a program, for comparison with the replay."""
    producer = {o['dst']: o for o in prog.ops if o['dst']}
    memo = {}

    def value(name):
        if name in memo:
            return memo[name]
        if name not in producer:
            return external(name)
        o = producer[name]
        if o['op'] == 'LOAD':
            result = ('raw', o['raw'])
        else:
            result = (o['op'],) + tuple(value(s) for s in o['srcs'])
        memo[name] = result
        return result

    return value


def check(rows, band, tile, tile_start):
    band_values = dataflow(band, lambda name: ('undefined', name))
    regs, gi = replay(rows, 0, {})
    for name in PERSIST:
        if regs['REG_' + name] != band_values(name):
            sys.exit('microcode: band constant %s is wrong after the band program' % name)
    tile_values = dataflow(tile, band_values)
    for index, name in enumerate(GT):
        if gi[index] != (tile_values(name), tuple(tile_values(g) for g in GT)):
            sys.exit('microcode: Gi of %s is wrong after the band and tile programs' % name)

    # The tile program alone must leave the band constants untouched.
    symbolic = {'REG_' + name: ('symbol', name) for name in PERSIST}
    regs, gi = replay(rows, tile_start, dict(symbolic))
    tile_values = dataflow(tile, lambda name: ('symbol', name))
    for index, name in enumerate(GT):
        if gi[index][0] != tile_values(name):
            sys.exit('microcode: Gi of %s is wrong after the tile program alone' % name)
    for name in PERSIST:
        if regs['REG_' + name] != ('symbol', name):
            sys.exit('microcode: the tile program overwrites %s' % name)


def verilog(rows, tile_start):
    out = [
        '// Microprogram of the setup arithmetic, generated by rtl/gen/setup_microcode.py; do not edit.',
        'module atw_setup_math_rom (',
        '    input      [ 8:0] address,',
        '    output reg [25:0] instruction',
        ');',
        '',
        '  // verilator lint_off UNUSEDPARAM',
        '  `include "atw_setup_math.vh"',
        '  // verilator lint_on UNUSEDPARAM',
        '',
        '  always @(*) begin',
        '    case (address)',
    ]
    for index, ((op, dst, a, b, note), wait) in enumerate(rows):
        if index == 0:
            out.append('      // BAND PROGRAM')
        if index == tile_start:
            out.append('      // TILE PROGRAM')
        line = "      9'd%d: instruction = {%s, %s, %s, %s, 4'd%d};" % (index, op, dst, a, b, wait)
        if note:
            line += '  // ' + note
        out.append(line)
    out += [
        "      default: instruction = {OP_NOP, REG_NONE, REG_NONE, REG_NONE, 4'd0};",
        '    endcase',
        '  end',
        '',
        'endmodule',
    ]
    return '\n'.join(out) + '\n'


def main():
    if len(sys.argv) != 2:
        sys.exit('usage: setup_microcode.py OUTPUT.v')
    fixed = {name: i for i, name in enumerate(PERSIST + GT)}
    band = band_program()
    tile = tile_program()
    band_issue, band_end = schedule(band, set())
    tile_issue, tile_end = schedule(tile, set(PERSIST))
    band_assign, band_top = allocate(band, band_issue, {n: fixed[n] for n in PERSIST}, {})
    persistent_busy = {fixed[n]: [(-1, 10**9)] for n in PERSIST}
    tile_assign, tile_top = allocate(tile, tile_issue, {n: fixed[n] for n in GT}, persistent_busy)

    band_rows = split_waits(rows_of(band, band_issue, band_end, band_assign, fixed, True))
    tile_rows = split_waits(rows_of(tile, tile_issue, tile_end, tile_assign, fixed, False))
    rows = band_rows + tile_rows
    tile_start = len(band_rows)
    check(rows, band, tile, tile_start)

    with open(sys.argv[1], 'w') as handle:
        handle.write(verilog(rows, tile_start))
    print('band: %d ops, %d cycles; tile: %d ops, %d cycles; %d rows, tile program at %d; '
          'top register %d' % (len(band.ops), band_end, len(tile.ops), tile_end, len(rows),
                               tile_start, max(band_top, tile_top)), file=sys.stderr)


main()
