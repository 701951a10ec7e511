#!/usr/bin/env python3
import argparse
import re
from pathlib import Path

MODULE = re.compile(r"^module\s+(\\\S+|\w+).*?^endmodule\n", re.S | re.M)
INSTANCE = re.compile(r"^  (\\\S+|[A-Za-z_]\w*)\s+(?:\\\S+|[A-Za-z_]\w*)\s+\(\s*$", re.M)


def plain_name(name):
    # Yosys names a uniquified module by its RTL module and instance path
    # (\fth_pe_ptr$fth_pe.g_frame[0].u_frame.u_ptr). The block libraries take
    # the module name for files and C++ symbols, so it is made a plain one.
    if "$" not in name:
        return name
    rtl, path = name.split("$", 1)
    path = re.sub(r"\W+", "_", path.split(".", 1)[-1]).strip("_")
    return f"{rtl}__{path}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist", type=Path)
    parser.add_argument("out", type=Path)
    parser.add_argument("--top", default="fth_top")
    parser.add_argument("blocks", nargs="*")
    args = parser.parse_args()

    # MODULES AND INSTANCES
    text = args.netlist.read_text()
    bodies = {m.group(1).lstrip("\\"): m.group(0) for m in MODULE.finditer(text)}
    children = {}
    for name, body in bodies.items():
        found = {cell.lstrip("\\") for cell in INSTANCE.findall(body)}
        children[name] = sorted(found & bodies.keys())

    # ONE FILE PER MODULE
    args.out.mkdir(parents=True, exist_ok=True)
    for name, body in bodies.items():
        for module in children[name] + [name]:
            if "$" in module:
                body = body.replace(f"\\{module} ", f"{plain_name(module)} ")
        (args.out / f"{plain_name(name)}.v").write_text(body)

    # BUILD ORDER
    def is_block(name):
        return name.split("$")[0] in args.blocks

    def own_modules(name):
        found = [name]
        for child in children[name]:
            if not is_block(child):
                found += own_modules(child)
        return found

    def inner_blocks(name):
        found = []
        for child in children[name]:
            found += [child] if is_block(child) else inner_blocks(child)
        return found

    lines = []

    def visit(name):
        for block in inner_blocks(name):
            visit(block)
        files = " ".join(f"{args.out}/{plain_name(m)}.v" for m in dict.fromkeys(own_modules(name)))
        inner = " ".join(plain_name(b) for b in inner_blocks(name))
        lines.append(f"{plain_name(name)}|{files}|{inner}")

    visit(args.top)
    (args.out / "blocks.txt").write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
