# usage: power_sites.py NETLIST_JSON TOP > binds.sv
import collections
import functools
import json
import sys

WIDE_BITS = 128
MAX_ENABLE = 2000
BINARY = {'$and': '&', '$or': '|', '$xor': '^', '$logic_and': '&&', '$logic_or': '||',
          '$eq': '==', '$ne': '!=', '$lt': '<', '$le': '<=', '$gt': '>', '$ge': '>='}
UNARY = {'$not': '~', '$logic_not': '!', '$reduce_and': '&', '$reduce_or': '|',
         '$reduce_bool': '|', '$reduce_xor': '^'}
BITWISE = ('$and', '$or', '$xor', '$not')

top = sys.argv[2]
module = json.load(open(sys.argv[1]))['modules'][top]
cells = module['cells']

# every net bit by the public names it has: the shortest path for enable terms, and a
# register's own name (ending in _r) for the labels
names = {}
registers = {}
for name, net in sorted(module['netnames'].items(), key=lambda item: (item[0].count('.'), item[0])):
    if net['hide_name']:
        continue
    width = len(net['bits'])
    for position, bit in enumerate(net['bits']):
        if isinstance(bit, str):
            continue
        index = net.get('offset', 0) + (width - 1 - position if net.get('upto') else position)
        names.setdefault(bit, (name, index, width, position))
        if name.endswith('_r'):
            registers.setdefault(bit, (name, index, width, position))
drivers = {}
for cell in cells.values():
    for port, direction in cell['port_directions'].items():
        if direction == 'output':
            for position, bit in enumerate(cell['connections'][port]):
                drivers[bit] = (cell, position)


def slices(bits, table, label=False):
    # a part of a net is taken by shift and size cast, because a bit select of a packed array
    # of more than one dimension picks an element
    runs = []
    for bit in reversed(bits):
        name, index, width, position = table.get(bit) or (operand_bit(bit), None, None, None)
        last = runs[-1] if runs else None
        if index is not None and last and last[0] == name and last[2] == index + 1:
            last[2], last[4] = index, position
        else:
            runs.append([name, index, index, width, position])
    text = []
    for name, high, low, width, position in runs:
        if high is None or (low == 0 and high + 1 == width):
            text.append(name)
        elif label:
            text.append(f'{name}[{high}]' if high == low else f'{name}[{high}:{low}]')
        else:
            text.append(f"{high - low + 1}'({name} >> {position})")
    return text


def operand(bits):
    text = slices(bits, names)
    return text[0] if len(text) == 1 else '{' + ', '.join(text) + '}'


def operand_bit(bit):
    return "1'b" + bit if isinstance(bit, str) else expression(bit)


@functools.lru_cache(maxsize=None)
def expression(bit):
    if isinstance(bit, str) or bit in names:
        return operand([bit])
    if bit not in drivers:
        raise ValueError(f'undriven enable bit {bit}')
    cell, position = drivers[bit]
    kind, port = cell['type'], cell['connections']
    if kind == '$mux':
        select = operand(port['S'])
        one, zero = expression(port['B'][position]), expression(port['A'][position])
        return select if (one, zero) == ("1'b1", "1'b0") else f'({select} ? {one} : {zero})'
    if kind == '$bmux':
        array = {names.get(bit, (None,))[0] for bit in port['A']}
        if None in array or len(array) != 1 or operand(port['A']) not in array:
            raise ValueError('$bmux over a part of a net')
        return f"1'({array.pop()} >> ({operand(port['S'])} * {len(port['Y'])} + {position}))"
    if kind == '$demux':
        width = len(port['A'])
        data = expression(port['A'][position % width])
        match = f'({operand(port["S"])} == {position // width})'
        return match if data == "1'b1" else f'({match} && {data})'
    if kind in BITWISE and len(port['A']) == len(port['Y']):
        port = {name: [port[name][position]] for name in ('A', 'B') if name in port}
    elif position != 0:
        raise ValueError(f'no expression for bit {position} of {kind}')
    operands = [operand(port[name]) for name in ('A', 'B') if name in port]
    if cell['parameters'].get('A_SIGNED', '0').endswith('1'):
        operands = [f'$signed({text})' for text in operands]
    if kind in UNARY:
        return f'{UNARY[kind]}({operands[0]})'
    if kind in BINARY:
        return f'({operands[0]} {BINARY[kind]} {operands[1]})'
    raise ValueError(f'no expression for cell type {kind}')


@functools.lru_cache(maxsize=None)
def load(bit, own):
    # condition under which the multiplexers in front of a flop bit pass anything but its output
    if bit == own:
        return "1'b0"
    if bit not in drivers or drivers[bit][0]['type'] not in ('$mux', '$bwmux', '$and', '$or'):
        return "1'b1"
    cell, position = drivers[bit]
    port = cell['connections']
    if cell['type'] in ('$and', '$or'):
        if own in (port['A'][position], port['B'][position]):
            raise ValueError(f'{cell["type"]} on its own output')
        return "1'b1"
    zero, one = load(port['A'][position], own), load(port['B'][position], own)
    if zero == one:
        return zero
    select = operand(port['S']) if cell['type'] == '$mux' else expression(port['S'][position])
    if (zero, one) == ("1'b0", "1'b1"):
        return select
    if (zero, one) == ("1'b1", "1'b0"):
        return f'!{select}'
    text = f'({select} ? {one} : {zero})'
    if len(text) > MAX_ENABLE:
        raise ValueError('enable too long')
    return text


sites = collections.defaultdict(list)
pieces = collections.defaultdict(list)
notes = collections.Counter()
for cell in cells.values():
    port = cell['connections']
    parameters = {name: int(value, 2) for name, value in cell['parameters'].items()
                  if name in ('WIDTH', 'SIZE', 'OFFSET', 'WR_PORTS', 'ABITS')}
    if cell['type'] == '$mem_v2':
        memory = cell['parameters']['MEMID'].lstrip('\\')
        width, address_width = parameters['WIDTH'], parameters['ABITS']
        for word in range(parameters['OFFSET'], parameters['OFFSET'] + parameters['SIZE']):
            terms = []
            for write in range(parameters['WR_PORTS']):
                enable = {expression(bit) for bit in port['WR_EN'][write * width:(write + 1) * width]}
                if len(enable) != 1:
                    sys.exit(f'{memory}: write port {write} has bit enables')
                address = operand(port['WR_ADDR'][write * address_width:(write + 1) * address_width])
                terms.append(f'({enable.pop()} && {address} == {word})')
            sites[(f'{memory}[{word}]', ' || '.join(terms))].extend([None] * width)
        continue
    if 'Q' not in port:
        continue
    if 'EN' in port:
        enable = (port['EN'][0], not cell['parameters'].get('EN_POLARITY', '1').endswith('1'))
    else:
        enable = ("1", False)

    # opt_dff leaves the enable of each entry of a register array in the data multiplexers
    try:
        conditions = [load(data, own) for data, own in zip(port['D'], port['Q'])]
    except ValueError as error:
        # a wide flop whose parts hold through multiplexers that cannot be printed is counted
        # on its own enable, which covers every part; narrow parts and flops without an enable
        # are left out
        label = ' '.join(slices(port['Q'], registers, True))
        if 'EN' not in port or len(port['Q']) < WIDE_BITS:
            notes[f'{registers.get(port["Q"][0], names[port["Q"][0]])[0]}: left out, {error}'] += 1
            continue
        notes[f'{label}: counted on the flop enable, {error}'] += 1
        conditions = ["1'b1"] * len(port['Q'])
    for bit, condition in zip(port['Q'], conditions):
        if condition != "1'b0":
            pieces[((registers.get(bit) or names[bit])[0], enable, condition)].append(bit)

# enables are written out only for registers that can reach the width
widths = collections.Counter()
for (name, _, _), bits in pieces.items():
    widths[name] += len(bits)
for (name, (bit, inverted), condition), bits in pieces.items():
    if widths[name] < WIDE_BITS:
        continue
    try:
        terms = [('!' if inverted else '') + expression(bit), condition]
    except ValueError as error:
        # a narrow part whose enable involves arithmetic is left out, a wide one is an error
        if len(bits) >= WIDE_BITS:
            sys.exit(f'{name}: {error}')
        notes[f'{name}: parts left out, {error}'] += 1
        continue
    terms = [term for term in terms if term != "1'b1"] or ["1'b1"]
    sites[(name, ' && '.join(terms))].extend(bits)

number = 0
for (name, enable), bits in sorted(sites.items()):
    if len(bits) < WIDE_BITS:
        continue
    if None in bits:
        label = name
    else:
        label = ', '.join(slices(sorted(bits, key=lambda bit: registers.get(bit, names[bit])[1]),
                                 registers.get(bits[0]) and registers or names, True))
    print(f'bind {top} acg_tb_power_probe_site #(\n'
          f'    .LABEL("{label}"),\n'
          f'    .BITS({len(bits)})\n'
          f') u_power_probe_{number} (\n'
          f'    .i_clk(i_clk),\n'
          f'    .i_enable({enable})\n'
          f');\n')
    number += 1
for note, parts in sorted(notes.items()):
    print(f'{note} ({parts} parts)', file=sys.stderr)
