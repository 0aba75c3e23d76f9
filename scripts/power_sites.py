# usage: power_sites.py TREE_JSON > binds.sv
# Lists the registers of 128 bits or more in a Verilator JSON tree with their load conditions
# and writes one bind of acg_tb_power_probe_site for each.
import json, sys, re

tree = json.load(open(sys.argv[1]))
addr = {}


def index(n):
    if isinstance(n, dict):
        if 'addr' in n:
            addr[n['addr']] = n
        for v in n.values():
            if isinstance(v, list):
                for c in v:
                    index(c)


index(tree)


def width(d, depth=0):
    if d is None or depth > 30:
        return None
    t = d['type']
    if t == 'BASICDTYPE':
        r = d.get('range')
        if r is None:
            return 1 if d.get('keyword') in ('logic', 'bit', 'reg') else None
        a, b = r.split(':')
        return abs(int(a) - int(b)) + 1
    if t == 'REFDTYPE':
        return width(addr.get(d.get('refDTypep')), depth + 1)
    if t in ('TYPEDEF', 'MEMBERDTYPE'):
        return width(addr.get(d.get('dtypep')), depth + 1)
    if t == 'PACKARRAYDTYPE':
        a, b = d['declRange'].strip('[]').split(':')
        inner = width(addr.get(d.get('refDTypep')), depth + 1)
        return None if inner is None else (abs(int(a) - int(b)) + 1) * inner
    if t == 'UNPACKARRAYDTYPE':
        a, b = d['declRange'].strip('[]').split(':')
        inner = width(addr.get(d.get('refDTypep')), depth + 1)
        if inner is None or isinstance(inner, tuple):
            return None
        return ('U', abs(int(a) - int(b)) + 1, inner)
    if t in ('STRUCTDTYPE', 'UNIONDTYPE'):
        ws = [width(addr.get(m['dtypep']), depth + 1) for m in d.get('membersp', [])]
        if any(w is None or isinstance(w, tuple) for w in ws):
            return None
        return max(ws) if t == 'UNIONDTYPE' else sum(ws)
    if t == 'ENUMDTYPE':
        return width(addr.get(d.get('refDTypep')), depth + 1)
    return None


def node_width(n):
    w = width(addr.get(n.get('dtypep')))
    if isinstance(w, tuple):
        return w[1] * w[2]
    return w


def const_int(n):
    if n['type'] != 'CONST':
        return None
    m = re.match(r"(\d+)'s?([hbd])([0-9a-fA-F_xXzZ]+)", n['name'])
    if not m:
        return None
    base = {'h': 16, 'b': 2, 'd': 10}[m.group(2)]
    try:
        return int(m.group(3).replace('_', ''), base)
    except ValueError:
        return None


class Unsupported(Exception):
    pass


BIN = {'AND': '&', 'OR': '|', 'XOR': '^', 'LOGAND': '&&', 'LOGOR': '||', 'EQ': '==',
       'NEQ': '!=', 'LT': '<', 'LTE': '<=', 'GT': '>', 'GTE': '>=', 'LTS': '<', 'LTES': '<=',
       'GTS': '>', 'GTES': '>=', 'ADD': '+', 'SUB': '-', 'MUL': '*', 'MULS': '*',
       'SHIFTL': '<<', 'SHIFTR': '>>', 'EQWILD': '==?', 'NEQWILD': '!=?', 'EQCASE': '===',
       'NEQCASE': '!=='}
UN = {'NOT': '~', 'LOGNOT': '!', 'REDOR': '|', 'REDAND': '&', 'REDXOR': '^', 'NEGATE': '-'}


def one(n, key):
    v = n.get(key) or []
    return v[0] if v else None


BINDINGS = {}
LOOP_INIT = {}


def render(n, scope):
    t = n['type']
    if t == 'VARREF':
        if n['name'] in BINDINGS:
            return "32'sd%d" % BINDINGS[n['name']]
        if n['name'] not in scope:
            raise Unsupported('local ' + n['name'])
        return n['name']
    if t == 'CONST':
        return n['name']
    if t in BIN:
        return '(%s %s %s)' % (render(one(n, 'lhsp'), scope), BIN[t], render(one(n, 'rhsp'), scope))
    if t in UN:
        return '(%s%s)' % (UN[t], render(one(n, 'lhsp'), scope))
    if t in ('EXTEND', 'EXTENDS'):
        return render(one(n, 'lhsp'), scope)
    if t == 'COND':
        return '(%s ? %s : %s)' % (render(one(n, 'condp'), scope), render(one(n, 'thenp'), scope),
                                   render(one(n, 'elsep'), scope))
    if t == 'SEL':
        w = n.get('widthConst')
        if w is None:
            raise Unsupported('select width')
        # bit offsets are flat, so the select is taken by shift and mask
        return '((%s >> %s) & {%d{1\'b1}})' % (render(one(n, 'fromp'), scope), render(one(n, 'lsbp'), scope), w)
    if t == 'ARRAYSEL':
        base = one(n, 'fromp')
        if base['type'] not in ('VARREF', 'ARRAYSEL', 'SEL'):
            raise Unsupported('index of an expression')
        return '%s[%s]' % (render(base, scope), render(one(n, 'bitp'), scope))
    if t == 'CONCAT':
        return '{%s, %s}' % (render(one(n, 'lhsp'), scope), render(one(n, 'rhsp'), scope))
    if t == 'REPLICATE':
        return '{%s{%s}}' % (render(one(n, 'countp'), scope), render(one(n, 'srcp'), scope))
    if t in ('ONEHOT', 'ONEHOT0'):
        return '$%s(%s)' % (t.lower(), render(one(n, 'lhsp'), scope))
    raise Unsupported(t)


def const_eval(n):
    t = n['type']
    if t == 'CONST':
        v = const_int(n)
        if v is None:
            raise Unsupported('const')
        return v
    if t == 'VARREF':
        if n['name'] in BINDINGS:
            return BINDINGS[n['name']]
        raise Unsupported('var')
    if t in ('EXTEND', 'EXTENDS'):
        return const_eval(one(n, 'lhsp'))
    ops = {'ADD': lambda a, b: a + b, 'SUB': lambda a, b: a - b, 'MUL': lambda a, b: a * b,
           'MULS': lambda a, b: a * b, 'SHIFTL': lambda a, b: a << b, 'SHIFTR': lambda a, b: a >> b,
           'AND': lambda a, b: a & b, 'OR': lambda a, b: a | b}
    if t in ops:
        return ops[t](const_eval(one(n, 'lhsp')), const_eval(one(n, 'rhsp')))
    if t == 'SEL':
        return (const_eval(one(n, 'fromp')) >> const_eval(one(n, 'lsbp'))) & ((1 << n['widthConst']) - 1)
    raise Unsupported(t)


def lhs_offset(lhs, scope):
    # (constant bit offset or None, offset expression text)
    if lhs['type'] == 'VARREF':
        return 0, '0'
    if lhs['type'] == 'SEL' and one(lhs, 'fromp')['type'] == 'VARREF':
        l = one(lhs, 'lsbp')
        try:
            return const_eval(l), None
        except Unsupported:
            return None, render(l, scope)
    if lhs['type'] == 'ARRAYSEL' and one(lhs, 'fromp')['type'] == 'VARREF':
        w = node_width(lhs)
        b = one(lhs, 'bitp')
        try:
            return const_eval(b) * w, None
        except Unsupported:
            return None, '(%s) * %d' % (render(b, scope), w)
    raise Unsupported('lhs shape')


def base_var(lhs):
    while lhs['type'] in ('SEL', 'ARRAYSEL', 'STRUCTSEL'):
        lhs = one(lhs, 'fromp')
    if lhs['type'] != 'VARREF':
        return None
    return lhs['name']


def conj(conds):
    if not conds:
        return "1'b1"
    return ' && '.join('(%s)' % c for c in conds)


class Assign:
    def __init__(self, target, written, whole, conds, rhs, order, problem):
        self.target = target
        self.written = written
        self.whole = whole
        self.conds = conds
        self.rhs = rhs
        self.order = order
        self.problem = problem


def walk_stmts(stmts, conds, scope, out, counter, problem=None):
    for s in stmts:
        t = s['type']
        if t in ('ASSIGNDLY', 'ASSIGN', 'ASSIGNW'):
            lhs = one(s, 'lhsp')
            target = base_var(lhs)
            if target is None:
                continue
            if t == 'ASSIGN' and one(s, 'rhsp')['type'] == 'CONST' and target not in scope:
                LOOP_INIT[target] = const_int(one(s, 'rhsp'))
            counter[0] += 1
            try:
                key = render(lhs, dict(scope, **{target: 1}))
            except Unsupported:
                key = target
            a = Assign(target, node_width(lhs), lhs['type'] == 'VARREF', list(conds),
                       one(s, 'rhsp'), counter[0], problem)
            try:
                a.offset, a.offset_expr = lhs_offset(lhs, scope)
            except Unsupported as e:
                a.offset, a.offset_expr = None, None
                a.problem = a.problem or str(e)
            a.key = key if lhs['type'] != 'VARREF' else target
            out.append(a)
        elif t == 'IF':
            try:
                c = render(one(s, 'condp'), scope)
                p = problem
            except Unsupported as e:
                c, p = "1'b1", problem or str(e)
            walk_stmts(s.get('thensp', []), conds + [c], scope, out, counter, p)
            walk_stmts(s.get('elsesp', []), conds + ['!(%s)' % c], scope, out, counter, p)
        elif t == 'CASE':
            try:
                sel = render(one(s, 'exprp'), scope)
                p0 = problem
            except Unsupported as e:
                sel, p0 = "1'b0", problem or str(e)
            seen = []
            for item in s.get('itemsp', []):
                items = item.get('condsp', [])
                if items:
                    try:
                        c = ' || '.join('(%s == %s)' % (sel, render(i, scope)) for i in items)
                        p = p0
                    except Unsupported as e:
                        c, p = "1'b1", p0 or str(e)
                    seen.append(c)
                    walk_stmts(item.get('stmtsp', []), conds + [c], scope, out, counter, p)
                else:
                    c = '!(%s)' % ' || '.join('(%s)' % x for x in seen) if seen else "1'b1"
                    walk_stmts(item.get('stmtsp', []), conds + [c], scope, out, counter, p0)
        elif t in ('BEGIN', 'GENBLOCK'):
            walk_stmts(s.get('stmtsp', []), conds, scope, out, counter, problem)
        elif t == 'LOOP':
            body = s.get('stmtsp', [])
            test = [x for x in body if x['type'] == 'LOOPTEST']
            var = limit = None
            if test:
                c = one(test[0], 'condp')
                if c['type'] in ('GT', 'GTS') and one(c, 'lhsp')['type'] == 'CONST' and \
                        one(c, 'rhsp')['type'] == 'VARREF':
                    var, limit = one(c, 'rhsp')['name'], const_int(one(c, 'lhsp'))
                elif c['type'] in ('LT', 'LTS') and one(c, 'rhsp')['type'] == 'CONST' and \
                        one(c, 'lhsp')['type'] == 'VARREF':
                    var, limit = one(c, 'lhsp')['name'], const_int(one(c, 'rhsp'))
            start = LOOP_INIT.get(var)
            inner = [x for x in body if x['type'] != 'LOOPTEST' and not (
                x['type'] == 'ASSIGN' and base_var(one(x, 'lhsp')) == var)]
            if var is None or limit is None or start is None or limit - start > 64:
                walk_stmts(inner, conds, scope, out, counter, problem or 'loop')
            else:
                for value in range(start, limit):
                    BINDINGS[var] = value
                    walk_stmts(inner, conds, scope, out, counter, problem)
                del BINDINGS[var]
        elif t == 'JUMPBLOCK':
            walk_stmts(s.get('stmtsp', []), conds, scope, out, counter, problem or 'jump')
        else:
            for k, v in s.items():
                if isinstance(v, list) and k.endswith('sp') and v and isinstance(v[0], dict) \
                        and v[0].get('type') in ('IF', 'ASSIGN', 'ASSIGNDLY', 'BEGIN', 'CASE'):
                    walk_stmts(v, conds, scope, out, counter, problem or t.lower())


def clocked(always):
    if always.get('keyword') == 'always_ff':
        return True
    for st in always.get('sentreep', []):
        for it in st.get('sensesp', []):
            if it.get('edgeType') in ('POS', 'NEG') or 'edge' in str(it.get('name', '')):
                return True
    return False


def module_items(stmts):
    for s in stmts:
        if s['type'] == 'GENBLOCK':
            yield from module_items(s.get('stmtsp', []) + s.get('itemsp', []))
        else:
            yield s


def is_reset(a):
    return any(c.replace(' ', '') in ('!(i_rst_n)', '(~i_rst_n)', '!((~i_rst_n))') or
               c.replace(' ', '').startswith('!(i_rst_n)') for c in a.conds)


def label_of(a, key):
    m = re.match(r"\(\((\w+) >> (\d+)'s?[hd]([0-9a-f]+)\) & \{(\d+)\{1'b1\}\}\)$", key)
    if m:
        base = 16 if "'h" in key or "'sh" in key else 10
        return '%s[%d +: %s]' % (m.group(1), int(m.group(3), base), m.group(4))
    return key


def analyse(m):
    scope = {}
    for s in module_items(m.get('stmtsp', [])):
        if s['type'] == 'VAR':
            scope[s['name']] = s
    seq, comb = [], []
    counter = [0]
    for s in module_items(m.get('stmtsp', [])):
        if s['type'] == 'ALWAYS':
            LOOP_INIT.clear()
            walk_stmts(s.get('stmtsp', []), [], scope, seq if clocked(s) else comb, counter)
    sites, skipped = [], []
    for name in sorted(set(a.target for a in seq)):
        var = scope.get(name)
        if var is None or name.startswith('_V'):
            continue
        w = width(addr.get(var['dtypep']))
        total = w[1] * w[2] if isinstance(w, tuple) else w
        if total is None or total < 128:
            continue
        loads = [a for a in seq if a.target == name and not is_reset(a)]
        wide = [a for a in loads if (a.written or 0) >= 128]
        if not wide:
            skipped.append((name, total, 'loaded in entries narrower than 128 bits'))
            continue
        # every wide load covers a bit range, expanded per entry when its index is a signal
        pieces = []
        for a in wide:
            problems = [a.problem] if a.problem else []
            term = conj(a.conds)
            rhs = a.rhs
            if rhs['type'] == 'VARREF' and any(c.target == rhs['name'] for c in comb):
                defs = [c for c in comb if c.target == rhs['name']]
                holds = [c for c in defs if c.rhs['type'] == 'VARREF' and
                         c.rhs['name'] == name and c.whole]
                if holds:
                    loads_n = [c for c in defs if c not in holds]
                    if loads_n and all((c.written or 0) < 128 for c in loads_n):
                        pieces = None
                        break
                    e = None
                    for c in sorted(defs, key=lambda x: x.order):
                        if c.problem:
                            problems.append(c.problem)
                        if c in holds:
                            e = "1'b0" if e is None else '!(%s) && (%s)' % (conj(c.conds), e)
                        else:
                            e = conj(c.conds) if e is None else '(%s) || (%s)' % (conj(c.conds), e)
                    term = '(%s) && (%s)' % (term, e)
            wbits = a.written
            if a.offset is not None:
                pieces.append((a.offset, a.offset + wbits, term, problems))
            elif a.offset_expr is not None:
                for k in range(total // wbits):
                    pieces.append((k * wbits, (k + 1) * wbits,
                                   '(%s) && ((%s) == %d)' % (term, a.offset_expr, k * wbits),
                                   problems))
            else:
                pieces.append((0, total, term, problems + ['lhs']))
        if pieces is None:
            skipped.append((name, total, 'next value built in entries narrower than 128 bits'))
            continue
        cuts = sorted(set([p[0] for p in pieces] + [p[1] for p in pieces]))
        segments = []
        for lo, hi in zip(cuts, cuts[1:]):
            cover = tuple(i for i, p in enumerate(pieces) if p[0] <= lo and hi <= p[1])
            if not cover:
                continue
            if segments and segments[-1][1] == lo and segments[-1][2] == cover:
                segments[-1][1] = hi
            else:
                segments.append([lo, hi, cover])
        for lo, hi, cover in segments:
            if hi - lo < 128:
                skipped.append(('%s[%d:%d]' % (name, hi - 1, lo), hi - lo, 'narrower than 128 bits'))
                continue
            enable = ' || '.join('(%s)' % pieces[i][2] for i in cover)
            problems = sorted(set(x for i in cover for x in pieces[i][3]))
            label = name if (lo, hi) == (0, total) else '%s[%d:%d]' % (name, hi - 1, lo)
            sites.append((label, hi - lo, enable, problems))
    return sites, skipped


skip_modules = ('acg_ram_sp', 'acg_ram_1r1w')
seen = set()
binds = []
notes = []
for m in tree['modulesp']:
    if m['type'] != 'MODULE':
        continue
    orig = m.get('origName', m['name'])
    if orig.startswith(skip_modules):
        continue
    scope = set(s['name'] for s in module_items(m.get('stmtsp', [])) if s['type'] == 'VAR')
    sites, skipped = analyse(m)
    for name, bits, why in skipped:
        notes.append('%s.%s (%d bits): %s' % (orig, name, bits, why))
    for label, bits, enable, problems in sites:
        base = re.match(r'\w+', label).group(0)
        var = [s for s in module_items(m.get('stmtsp', [])) if s['type'] == 'VAR' and s['name'] == base][0]
        w = width(addr.get(var['dtypep']))
        total = w[1] * w[2] if isinstance(w, tuple) else w
        key = (orig, label, total, enable)
        if key in seen:
            continue
        seen.add(key)
        if problems or 'i_clk' not in scope:
            notes.append('%s.%s: enable not derived (%s)' % (orig, label, ','.join(problems) or 'no i_clk'))
            binds.append((orig, label, bits, total, base, "1'b1", True))
        else:
            binds.append((orig, label, bits, total, base, enable, False))

for n in sorted(set(notes)):
    print(n, file=sys.stderr)
out = []
for i, (orig, label, bits, total, base, enable, unknown) in enumerate(binds):
    out.append('bind %s acg_tb_power_probe_site #(' % orig)
    out.append('    .LABEL("%s%s"),' % (label, ' enable not derived' if unknown else ''))
    out.append('    .BITS($bits(%s) == %d ? %d : 0)' % (base, total, bits))
    out.append(') u_power_probe_%d (' % i)
    out.append('    .i_clk   (i_clk),')
    out.append('    .i_enable((%s) != 0)' % enable)
    out.append(');')
    out.append('')
print('\n'.join(out))
if len(sys.argv) > 2 and sys.argv[2] == 'debug':
    mod, name = sys.argv[3], sys.argv[4]
    m = [x for x in tree['modulesp'] if x['name'] == mod][0]
    scope = {s['name']: s for s in module_items(m.get('stmtsp', [])) if s['type'] == 'VAR'}
    seq, comb = [], []
    for s in module_items(m.get('stmtsp', [])):
        if s['type'] == 'ALWAYS':
            LOOP_INIT.clear()
            walk_stmts(s.get('stmtsp', []), [], scope, seq if clocked(s) else comb, [0])
    for a in seq + comb:
        if a.target == name or (a.rhs.get('type') == 'VARREF' and a.rhs['name'] == name):
            print('SEQ' if a in seq else 'COMB', a.target, a.written, a.whole, a.key[:60], a.conds, a.rhs['type'], a.rhs.get('name'), a.problem)
