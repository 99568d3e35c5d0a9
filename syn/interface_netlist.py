#!/usr/bin/env python3
# ============================================================================
# interface_netlist.py : Border logic of a kept block, for the top timing
# ============================================================================
# Usage: interface_netlist.py MODULE_NETLIST OUTPUT LIBERTY... [--skip NET...]

import gzip
import re
import sys

# ----------------------------------------------------------------------------
# Pin directions and sequential cells from the libraries
# ----------------------------------------------------------------------------


def read_libraries(paths):
    outputs = {}
    sequential = set()
    cell_re = re.compile(r'^\s*cell\s*\(\s*"?([\w]+)"?\s*\)')
    pin_re = re.compile(r'^\s*(?:pin|bus)\s*\(\s*"?([\w\[\]]+)"?\s*\)')
    dir_re = re.compile(r'^\s*direction\s*:\s*(\w+)')
    seq_re = re.compile(r'^\s*(ff|latch|memory)\s*\(|^\s*timing_type\s*:\s*"?setup_rising')
    for path in paths:
        opener = gzip.open if path.endswith('.gz') else open
        cell = None
        pin = None
        with opener(path, 'rt') as handle:
            for line in handle:
                match = cell_re.match(line)
                if match:
                    cell = match.group(1)
                    outputs.setdefault(cell, set())
                    pin = None
                    continue
                match = pin_re.match(line)
                if match and cell:
                    pin = match.group(1)
                    continue
                match = dir_re.match(line)
                if match and cell and pin and match.group(1) == 'output':
                    outputs[cell].add(pin)
                    continue
                if cell and seq_re.match(line):
                    sequential.add(cell)
    return outputs, sequential


# ----------------------------------------------------------------------------
# Netlist
# ----------------------------------------------------------------------------

def split_nets(text):
    text = text.strip()
    if text.startswith('{'):
        return [part.strip() for part in text[1:-1].split(',') if part.strip()]
    return [text] if text else []


def read_module(path):
    header = []
    ports = {}
    instances = []
    connection_re = re.compile(r'\.(\w+)\s*\((.*?)\)\s*,?\s*$')
    with open(path) as handle:
        lines = iter(handle)
        for line in lines:
            header.append(line)
            if line.rstrip().endswith(');'):
                break
        current = None
        for line in lines:
            stripped = line.strip()
            if current is None:
                if stripped.startswith(('input', 'output')):
                    words = stripped.rstrip(';').split()
                    direction = words[0]
                    name = words[-1]
                    width = 1
                    if len(words) == 3:
                        high, low = words[1][1:-1].split(':')
                        width = int(high) - int(low) + 1
                    ports[name] = (direction, width, line)
                elif stripped.startswith('wire') or stripped == '' or stripped == 'endmodule':
                    continue
                elif stripped.endswith('('):
                    words = stripped[:-1].split()
                    current = {'cell': words[0], 'text': [line], 'pins': []}
                continue
            current['text'].append(line)
            if stripped == ');':
                instances.append(current)
                current = None
                continue
            match = connection_re.match(stripped)
            if match:
                current['pins'].append((match.group(1), split_nets(match.group(2))))
    return header, ports, instances


def main():
    args = sys.argv[1:]
    skip = {'clk', 'rst_n'}
    if '--skip' in args:
        index = args.index('--skip')
        skip = set(args[index + 1:])
        args = args[:index]
    netlist, output = args[0], args[1]
    outputs, sequential = read_libraries(args[2:])
    header, ports, instances = read_module(netlist)

    # Drivers and loads of every net
    driver = {}
    loads = {}
    for number, instance in enumerate(instances):
        cell_outputs = outputs.get(instance['cell'])
        if cell_outputs is None:
            sys.exit(f"interface_netlist.py: no library cell {instance['cell']}")
        for pin, nets in instance['pins']:
            for net in nets:
                if pin in cell_outputs:
                    driver[net] = number
                else:
                    loads.setdefault(net, []).append(number)

    def port_bits(name):
        direction, width, _ = ports[name]
        if width == 1:
            return [name]
        return [f'{name}[{bit}]' for bit in range(width)]

    def is_register(number):
        return instances[number]['cell'] in sequential

    def nets_of(number, want_outputs):
        cell_outputs = outputs[instances[number]['cell']]
        for pin, nets in instances[number]['pins']:
            if (pin in cell_outputs) == want_outputs:
                yield from nets

    kept = set()

    # Forward from the inputs to the first registers
    frontier = [bit for name, port in ports.items()
                if port[0] == 'input' and name not in skip for bit in port_bits(name)]
    seen = set(frontier)
    while frontier:
        net = frontier.pop()
        for number in loads.get(net, []):
            if number in kept:
                continue
            kept.add(number)
            if is_register(number):
                continue
            for out_net in nets_of(number, True):
                if out_net not in seen:
                    seen.add(out_net)
                    frontier.append(out_net)

    # Back from the outputs to the last registers
    frontier = [bit for name, port in ports.items()
                if port[0] == 'output' for bit in port_bits(name)]
    seen = set(frontier)
    expanded = set()
    while frontier:
        net = frontier.pop()
        number = driver.get(net)
        if number is None or number in expanded:
            continue
        kept.add(number)
        expanded.add(number)
        if is_register(number):
            continue
        for in_net in nets_of(number, False):
            if in_net not in seen and in_net not in skip:
                seen.add(in_net)
                frontier.append(in_net)

    # Every load of a net that a kept cell drives, for its pin count
    leaves = set()
    for number in kept:
        for net in nets_of(number, True):
            for load in loads.get(net, []):
                if load not in kept:
                    leaves.add(load)
    chosen = sorted(kept | leaves)

    # Nets used by the chosen cells, declared as wires unless ports
    port_names = set(ports)
    wires = set()
    for number in chosen:
        for _, nets in instances[number]['pins']:
            for net in nets:
                base = net if net.startswith('\\') else net.split('[')[0]
                if base not in port_names and not net.startswith(("1'b", "1'h")):
                    wires.add(net)

    with open(output, 'w') as out:
        out.write(f'// Interface logic of {netlist}, written by syn/interface_netlist.py\n')
        out.writelines(header)
        for name in ports:
            out.write(ports[name][2])
        for net in sorted(wires):
            out.write(f'  wire {net} ;\n')
        for number in chosen:
            out.writelines(instances[number]['text'])
        out.write('endmodule\n')
    print(f'{len(instances)} cells, {len(kept)} on border paths, {len(leaves)} loads kept, '
          f'{len(chosen)} written')


if __name__ == '__main__':
    main()
