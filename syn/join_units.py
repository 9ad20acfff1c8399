#!/usr/bin/env python3
"""Join the netlists of units synthesized alone into one top netlist for timing."""

import collections
import re
import sys


def read_spec(path):
    """Return the instances and joins of a join file."""
    instances = []
    joins = []
    for line in open(path):
        fields = line.split('#')[0].split()
        if not fields:
            continue
        if fields[0] == 'inst':
            instances.append((fields[1], fields[2]))
        elif fields[0] == 'join':
            joins.append(tuple(fields[1:5]))
        else:
            sys.exit(f'join_units: unknown line in {path}: {line.strip()}')
    return instances, joins


def read_ports(module, path):
    """Return the ports of one module of a Yosys netlist as name: (direction, width)."""
    ports = collections.OrderedDict()
    inside = False
    for line in open(path):
        if not inside:
            inside = re.match(r'module\s+' + re.escape(module) + r'\s*\(', line) is not None
            continue
        port = re.match(r'\s*(input|output|inout)\s+(\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;', line)
        if port:
            width = 1 if not port.group(2) else abs(int(port.group(3)) - int(port.group(4))) + 1
            ports[port.group(5).lstrip('\\')] = (port.group(1), width)
        elif re.match(r'\s*endmodule', line):
            break
    if not ports:
        sys.exit(f'join_units: module {module} not found in {path}')
    return ports


def escaped(name):
    return name if re.fullmatch(r'[A-Za-z_]\w*', name) else '\\' + name + ' '


def plain(name):
    return re.sub(r'\W', '_', name)


def main():
    spec, syn_dir, out_dir = sys.argv[1:4]
    instances, joins = read_spec(spec)

    # Read every unit's ports
    netlists = {}
    ports = {}
    for instance, module in instances:
        netlists[instance] = f'{syn_dir}/{module}_full/results/asap7/{module}_ring_full/base/1_2_yosys.v'
        print(f'join_units: reading {module} for {instance}')
        ports[instance] = read_ports(module, netlists[instance])

    # Join the interface ports field by field
    nets = {instance: {} for instance, _ in instances}
    wires = []
    joined = []
    for first, first_prefix, second, second_prefix in joins:
        count = 0
        for port, (_, width) in ports[first].items():
            if port != first_prefix and not port.startswith(first_prefix + '.'):
                continue
            other = second_prefix + port[len(first_prefix):]
            if other not in ports[second] or ports[second][other][1] != width:
                sys.exit(f'join_units: {first}.{port} has no match {second}.{other}')
            net = 'join_' + plain(f'{first}_{port}')
            wires.append((net, width))
            nets[first][port] = net
            nets[second][other] = net
            joined.append(f'{net} {first} {port} {second} {other}')
            count += 1
        if count == 0:
            sys.exit(f'join_units: {first}.{first_prefix} matched no port')
    print(f'join_units: {len(joined)} joined nets')

    # Every other port becomes a port of the top
    top_ports = [('clk', 'input', 1), ('rst', 'input', 1)]
    for instance, _ in instances:
        for port, (direction, width) in ports[instance].items():
            if port in nets[instance]:
                continue
            if port in ('clk', 'rst'):
                nets[instance][port] = port
                continue
            net = plain(f'{instance}__{port}')
            nets[instance][port] = net
            top_ports.append((net, direction, width))

    # Write the top netlist, the netlist list and the joined nets
    with open(f'{out_dir}/joined.v', 'w') as top:
        top.write('module joined (\n    %s\n);\n' % ',\n    '.join(name for name, _, _ in top_ports))
        for name, direction, width in top_ports:
            top.write(f'  {direction} {"" if width == 1 else f"[{width - 1}:0] "}{name};\n')
        for name, width in wires:
            top.write(f'  wire {"" if width == 1 else f"[{width - 1}:0] "}{name};\n')
        for instance, module in instances:
            connections = ',\n'.join(f'      .{escaped(port)}({nets[instance][port]})'
                                     for port in ports[instance])
            top.write(f'  {escaped(module)} {instance} (\n{connections}\n  );\n')
        top.write('endmodule\n')
    with open(f'{out_dir}/netlists.txt', 'w') as listing:
        listing.write('\n'.join(netlists[instance] for instance, _ in instances) + '\n')
    with open(f'{out_dir}/joins.txt', 'w') as listing:
        listing.write('\n'.join(joined) + '\n')


main()
