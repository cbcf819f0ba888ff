#!/usr/bin/env python3

import re
import sys

NAME = r"(?:\\\S+|[A-Za-z_][\w$]*)"
INSTANCE = re.compile(r"(" + NAME + r")\s+(" + NAME + r")\s*\((.*)\)", re.S)
DECLARATION = re.compile(r"(input|output|inout|wire|reg|assign|supply0|supply1)\b")
FLOP = re.compile(r"(DFF|SDF|ASYNC_DFF|DHL|DLL)")
MACRO = re.compile(r"fake(ram|regfile)")


def fail(text):
    sys.exit("cell_count: " + text)


def parse(path):
    with open(path) as handle:
        text = handle.read()
    text = re.sub(r"\(\*.*?\*\)", " ", text, flags=re.S)
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    text = re.sub(r"//[^\n]*", " ", text)
    text = re.sub(r"\bendmodule\b", "endmodule;", text)
    modules = {}
    current = None
    for statement in text.split(";"):
        statement = statement.strip()
        if not statement:
            continue
        if statement.startswith("module "):
            if current is not None:
                fail("module inside module " + current)
            match = re.match(r"module\s+(" + NAME + r")", statement)
            if not match:
                fail("unparsed module header: " + statement[:80])
            current = match.group(1).lstrip("\\")
            modules[current] = []
        elif statement == "endmodule":
            if current is None:
                fail("endmodule outside a module")
            current = None
        elif current is None:
            fail("statement outside a module: " + statement[:80])
        elif DECLARATION.match(statement):
            continue
        else:
            match = INSTANCE.fullmatch(statement)
            if not match:
                fail("unparsed statement in " + current + ": " + statement[:80])
            modules[current].append((match.group(1).lstrip("\\"), match.group(2).lstrip("\\")))
    if current is not None:
        fail("netlist ends inside module " + current)
    return modules


def main():
    if len(sys.argv) not in (3, 4):
        fail("usage: cell_count.py NETLIST TOP [DEPTH]")
    modules = parse(sys.argv[1])
    top = sys.argv[2]
    depth = int(sys.argv[3]) if len(sys.argv) == 4 else 3
    if top not in modules:
        fail("no module " + top)
    totals = {}

    def count(module):
        if module not in totals:
            cells = flops = macros = 0
            # a cell whose type is no module of the netlist is a standard cell or a macro
            for cell_type, _ in modules[module]:
                if cell_type in modules:
                    below = count(cell_type)
                    cells, flops, macros = cells + below[0], flops + below[1], macros + below[2]
                elif MACRO.match(cell_type):
                    macros += 1
                else:
                    cells += 1
                    flops += 1 if FLOP.match(cell_type) else 0
            totals[module] = (cells, flops, macros)
        return totals[module]

    # every instance to the depth, with the cells of the modules below it
    def show(module, path, level):
        cells, flops, macros = count(module)
        print(f"{path}\t{cells}\t{flops}\t{macros}")
        if level < depth:
            for cell_type, name in modules[module]:
                if cell_type in modules:
                    show(cell_type, path + "/" + name, level + 1)

    print("instance\tcells\tflops\tmacros")
    show(top, top, 0)


if __name__ == "__main__":
    main()
