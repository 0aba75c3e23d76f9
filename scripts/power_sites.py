# usage: power_sites.py NETLIST_JSON ENABLES_SELECTION > binds.sv
import collections
import json
import re
import sys

WIDE_BITS = 128
top = json.load(open(sys.argv[1]))['modules']['acg_link_endpoint']

# every net bit by its name in the design, a register's own name first
names = {}
for name, net in sorted(top['netnames'].items(), key=lambda item: (
        '$' in item[0], not re.search(r'_r(\[\d+\])?$', item[0]), item[0].count('.'), item[0])):
    for index, bit in enumerate(net['bits']):
        names.setdefault(bit, (name, index, len(net['bits'])))

# a flop without an enable loads every cycle, unless it feeds back into itself, which makes it a
# set of narrow registers that is left out
sites = collections.defaultdict(list)
plain = collections.Counter()
for cell in top['cells'].values():
    port = cell['connections']
    if 'EN' not in port and 'acg_loop' in cell['attributes']:
        plain.update(names[bit][0] for bit in port['Q'])
        continue
    name, index, width = names[port['EN'][0]] if 'EN' in port else ("1'b1", 0, 1)
    if '$' in name:
        sys.exit(f'enable {name} has no name in the design')
    name = re.sub(r'^enable_\d+$', r'u_power_enable.\g<0>', name)
    enable = name if width == 1 else f"1'({name} >> {index})"
    if cell['parameters'].get('EN_POLARITY', '1').endswith('0'):
        enable = f'!{enable}'
    for bit in port['Q']:
        sites[(names[bit][0], enable)].append(names[bit][1])

# a label names the register, or its bit ranges where only part of it loads on this enable
wide = [(key, sorted(bits, reverse=True))
        for key, bits in sorted(sites.items()) if len(bits) >= WIDE_BITS]
for number, ((name, enable), bits) in enumerate(wide):
    starts = [i for i, bit in enumerate(bits) if i == 0 or bits[i - 1] != bit + 1]
    ranges = [(bits[i], bits[j - 1]) for i, j in zip(starts, starts[1:] + [len(bits)])]
    label = name if len(bits) == len(top['netnames'][name]['bits']) else ', '.join(
        f'{name}[{high}:{low}]' if high != low else f'{name}[{high}]' for high, low in ranges)
    print(f'bind acg_link_endpoint acg_tb_power_probe_site #(.LABEL("{label}"), '
          f'.BITS({len(bits)})) u_power_probe_{number} (.i_clk(i_clk), .i_enable({enable}));')
used = sorted({name for (_, enable), _ in wide for name in re.findall(r'enable_\d+', enable)})
open(sys.argv[2], 'w').write(''.join(f'acg_link_endpoint/{name}\n' for name in used))
print('left out, no enable:', ', '.join(name for name in sorted(plain) if plain[name] >= WIDE_BITS),
      file=sys.stderr)
