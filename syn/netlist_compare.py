#!/usr/bin/env python3
"""Compares two flattened Yosys JSON netlists of one unit up to the names of internal wires and cells."""
import json
import sys
from collections import Counter

ROUND_LIMIT = 5000


def digest(*parts):
    """A 64-bit label, stable within one process, which is all the comparison needs."""
    return hash(parts)


class Netlist:
    """Cells and output ports as nodes, each with a label and its input bits."""

    def __init__(self, path, unit):
        module = json.load(open(path))["modules"][unit]
        self.names = []
        self.labels = []
        self.inputs = []
        self.drivers = {}
        for name, port in sorted(module["ports"].items()):
            if port["direction"] != "output":
                for index, bit in enumerate(port["bits"]):
                    self.drivers.setdefault(bit, []).append(("port", name, index))
        for name, cell in sorted(module["cells"].items()):
            kind = cell["type"]
            if kind in ("$memrd", "$memrd_v2", "$memwr", "$memwr_v2", "$meminit", "$meminit_v2"):
                raise ValueError(f"{path}: split memory cell {name} ({kind}) is not handled")
            if "port_directions" not in cell:
                raise ValueError(f"{path}: cell {name} of unknown type {kind}")
            # A memory's name is the only parameter that names something
            params = tuple(sorted((key, value) for key, value in cell["parameters"].items() if key != "MEMID"))
            node = len(self.names)
            self.names.append(name)
            self.labels.append(digest("cell", kind, params))
            ports = []
            for port, bits in sorted(cell["connections"].items()):
                direction = cell["port_directions"][port]
                if direction in ("input", "inout"):
                    ports.append((port, bits))
                if direction in ("output", "inout"):
                    for index, bit in enumerate(bits):
                        self.drivers.setdefault(bit, []).append((node, port, index))
            self.inputs.append(ports)
        for name, port in sorted(module["ports"].items()):
            if port["direction"] != "input":
                self.names.append(f"port {name}")
                self.labels.append(digest("output", name))
                self.inputs.append([("", port["bits"])])

    def refine(self):
        """One round: every node takes its own label and the labels driving its inputs."""
        bit_labels = {}

        def bit_label(bit):
            if isinstance(bit, str):
                return digest("constant", bit)
            found = bit_labels.get(bit)
            if found is None:
                sources = []
                for source in self.drivers.get(bit, []):
                    if source[0] == "port":
                        sources.append(digest(*source))
                    else:
                        sources.append(digest(self.labels[source[0]], source[1], source[2]))
                found = digest("bit", tuple(sorted(sources)))
                bit_labels[bit] = found
            return found

        self.labels = [
            digest(label, tuple((port, tuple(bit_label(bit) for bit in bits)) for port, bits in ports))
            for label, ports in zip(self.labels, self.inputs)
        ]


def main():
    unit, first_path, second_path = sys.argv[1:4]
    first_name, second_name = sys.argv[4:6] if len(sys.argv) > 5 else ("first", "second")
    try:
        first = Netlist(first_path, unit)
        second = Netlist(second_path, unit)
    except (ValueError, KeyError, OSError) as error:
        print(f"FAIL {unit}, netlist not read: {error}")
        return 2

    # Colour refinement on both netlists together, until no class splits
    classes = len(set(first.labels) | set(second.labels))
    rounds = 0
    while True:
        first.refine()
        second.refine()
        rounds += 1
        count = len(set(first.labels) | set(second.labels))
        if count == classes:
            break
        classes = count
        if rounds == ROUND_LIMIT:
            print(f"FAIL {unit}, refinement undecided after {rounds} rounds")
            return 2

    first_counts = Counter(first.labels)
    second_counts = Counter(second.labels)
    nodes = f"{len(first.labels):,} nodes at {first_name}, {len(second.labels):,} at {second_name}"
    if first_counts == second_counts:
        print(f"SAME {unit}: {first_name} and {second_name} give the same flattened netlist up to "
              f"internal names ({nodes}, {classes:,} classes after {rounds} rounds)")
        return 0
    only_first = first_counts - second_counts
    only_second = second_counts - first_counts
    print(f"DIFFERENT {unit}: {sum(only_first.values()):,} nodes of {first_name} and "
          f"{sum(only_second.values()):,} of {second_name} have no match ({nodes})")
    for netlist, extra, name in ((first, only_first, first_name), (second, only_second, second_name)):
        sample = [netlist.names[index] for index, label in enumerate(netlist.labels) if label in extra][:10]
        print(f"  unmatched at {name}: " + ", ".join(sample))
    return 1


if __name__ == "__main__":
    sys.exit(main())
