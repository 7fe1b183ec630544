#!/usr/bin/env python3
"""Layout blocks of a netlist with kept modules"""

import argparse
import gzip
import hashlib
import math
import pathlib
import re
import subprocess
import sys

DECLARATIONS = {"input", "output", "inout"}
SKIPPED = {"wire", "reg", "assign", "supply0", "supply1", "tri", "wand", "wor", "parameter",
           "localparam", "defparam", "specify", "endspecify", "timescale", "`timescale"}
MODULE_START = re.compile(r"^\s*module\s+(\\\S+|[A-Za-z_][\w$]*)", re.M)
MODULE_END = re.compile(r"^\s*endmodule\b", re.M)
RANGE = re.compile(r"\[\s*(-?\d+)\s*:\s*(-?\d+)\s*\]")
ATTRIBUTE = re.compile(r"\(\*.*?\*\)", re.S)
LINE_COMMENT = re.compile(r"//[^\n]*")
BLOCK_COMMENT = re.compile(r"/\*.*?\*/", re.S)

# Pin places per micrometre of die edge, from the pin layers of the layout
# configuration (M4 and M6 across, M5 and M7 along, a pitch of 48 and 64 nm
# each, one free track between pins), and the share of them that a block may
# fill, to leave the router room at the edge
PIN_PLACES_PER_UM = 1 / (2 * 0.048) + 1 / (2 * 0.064)
PIN_PLACE_SHARE = 0.6
CORE_UTILIZATION = 0.40
CORE_MARGIN_UM = 2.0


class Module:
    def __init__(self, name, text):
        self.name = name
        self.text = text
        self.port_bits = 0
        self.cells = {}
        self.children = []

    def own_cells(self, modules):
        return sum(count for cell, count in self.cells.items() if cell not in modules)


def strip_text(text):
    text = BLOCK_COMMENT.sub(" ", text)
    text = LINE_COMMENT.sub(" ", text)
    return ATTRIBUTE.sub(" ", text)


def first_word(statement):
    match = re.match(r"\s*(\\\S+|[`A-Za-z_][\w$]*)", statement)
    return match.group(1) if match else ""


def declared_bits(statement):
    """Bits of one input, output or inout declaration"""
    body = statement.split(None, 1)[1] if len(statement.split(None, 1)) > 1 else ""
    body = re.sub(r"^\s*(wire|reg|logic|signed)\b", " ", body)
    width = 1
    ranges = RANGE.findall(body)
    for high, low in ranges:
        width *= abs(int(high) - int(low)) + 1
    body = RANGE.sub(" ", body)
    names = [name for name in re.split(r"\s*,\s*", body.strip()) if name]
    return width * len(names)


def parse_module(name, text):
    module = Module(name, text)
    body = strip_text(text)
    header_end = body.find(";")
    header = body[:header_end]
    for statement in body[header_end + 1:].split(";"):
        word = first_word(statement)
        if not word or word == "endmodule":
            continue
        if word in DECLARATIONS:
            module.port_bits += declared_bits(statement.strip())
        elif word in SKIPPED or word.startswith("`"):
            continue
        else:
            rest = statement.strip()[len(word):].lstrip()
            if rest.startswith("#"):
                depth = 0
                for index, char in enumerate(rest):
                    depth += char == "("
                    depth -= char == ")"
                    if depth == 0 and char == ")":
                        rest = rest[index + 1:].lstrip()
                        break
            if not rest or not (rest[0] == "\\" or rest[0].isalpha() or rest[0] == "_"):
                continue
            module.cells[word] = module.cells.get(word, 0) + 1
    # ANSI headers declare the ports in the header itself
    if module.port_bits == 0 and "(" in header:
        inner = header[header.find("(") + 1:header.rfind(")")]
        direction_bits = 0
        for part in re.split(r",(?![^\[]*\])", inner):
            part = part.strip()
            if first_word(part) in DECLARATIONS:
                direction_bits = 0
                width = 1
                for high, low in RANGE.findall(part):
                    width *= abs(int(high) - int(low)) + 1
                direction_bits = width
                module.port_bits += width
            elif part:
                module.port_bits += direction_bits or 1
    return module


def read_netlist(path):
    text = path.read_text()
    modules = {}
    position = 0
    while True:
        start = MODULE_START.search(text, position)
        if not start:
            break
        end = MODULE_END.search(text, start.end())
        if not end:
            raise SystemExit(f"pnr_blocks: module {start.group(1)} has no endmodule in {path}")
        name = start.group(1)
        modules[name] = parse_module(name, text[start.start():end.end()] + "\n")
        position = end.end()
    for module in modules.values():
        module.children = sorted(cell for cell in module.cells if cell in modules)
    return modules


def read_areas(liberty_files):
    areas = {}
    for path in liberty_files:
        opener = gzip.open if path.endswith(".gz") else open
        cell = None
        with opener(path, "rt", errors="replace") as handle:
            for line in handle:
                match = re.match(r"\s*cell\s*\(\s*\"?([^\"\s)]+)\"?\s*\)", line)
                if match:
                    cell = match.group(1)
                    continue
                match = re.match(r"\s*area\s*:\s*([0-9.eE+-]+)", line)
                if match and cell and cell not in areas:
                    areas[cell] = float(match.group(1))
    return areas


class Design:
    def __init__(self, modules, areas):
        self.modules = modules
        self.areas = areas
        self.total_memo = {}
        self.signature_memo = {}

    def totals(self, name):
        """Cells, macros and area of a module with everything below it"""
        if name in self.total_memo:
            return self.total_memo[name]
        module = self.modules[name]
        cells = macros = 0
        area = 0.0
        for cell, count in module.cells.items():
            if cell in self.modules:
                child_cells, child_macros, child_area = self.totals(cell)
                cells += count * child_cells
                macros += count * child_macros
                area += count * child_area
            else:
                if cell not in self.areas:
                    raise SystemExit(f"pnr_blocks: no area for cell {cell} in {name}")
                cells += count
                area += count * self.areas[cell]
                macros += count if cell.startswith("fake") else 0
        self.total_memo[name] = (cells, macros, area)
        return self.total_memo[name]

    def signature(self, name):
        """Hash of a module's text and of everything below it, without names"""
        if name in self.signature_memo:
            return self.signature_memo[name]
        module = self.modules[name]
        text = module.text.replace(name, "\0", 1)
        for child in module.children:
            text = re.sub(r"(?<![\w$\\])" + re.escape(child) + r"(?=\s)", self.signature(child), text)
        self.signature_memo[name] = hashlib.sha256(text.encode()).hexdigest()[:16]
        return self.signature_memo[name]

    def below(self, name):
        """The module and every module below it, children first"""
        order = []
        for child in self.modules[name].children:
            for entry in self.below(child):
                if entry not in order:
                    order.append(entry)
        order.append(name)
        return order


def block_name(module):
    """A layout name for a module, without the characters of copies"""
    return re.sub(r"[^A-Za-z0-9_]", "_", module)


def die_side(pins, area):
    """Side of a square die if the pins need more edge than the cells give"""
    cell_side = math.sqrt(area / CORE_UTILIZATION) + 2 * CORE_MARGIN_UM
    pin_side = pins / (4 * PIN_PLACES_PER_UM * PIN_PLACE_SHARE)
    if pin_side <= cell_side:
        return None
    return math.ceil(pin_side)


def write_glue(design, name, netlist_dir, liberty_files):
    """The module without its kept children, their pins made ports"""
    module = design.modules[name]
    glue = block_name(f"{name}_glue")
    source = netlist_dir / f"{glue}_source.v"
    source.write_text("".join(design.modules[entry].text for entry in design.below(name)))
    target = netlist_dir / f"{glue}.v"
    children = " ".join(f"{name}/t:{child}" for child in module.children)
    script = "; ".join([
        *[f"read_liberty -lib {path}" for path in liberty_files],
        f"read_verilog {source}",
        f"hierarchy -top {name}",
        f"expose -evert {children}",
        # The clock reaches the kept children through the clock tree
        f"delete {name}/w:*.clk",
        f"rename {name} {glue}",
        f"hierarchy -top {glue}",
        "opt_clean -purge",
        "hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L",
        "insbuf -buf BUFx2_ASAP7_75t_R A Y",
        "opt_clean",
        f"write_verilog -noattr -noexpr {target}",
    ])
    log = netlist_dir / f"{glue}.log"
    with open(log, "w") as handle:
        result = subprocess.run(["yosys", "-p", script], stdout=handle, stderr=subprocess.STDOUT)
    if result.returncode != 0:
        raise SystemExit(f"pnr_blocks: the glue of {name} was not written, see {log}")
    source.unlink()
    return glue, target


def plan(args):
    netlist = pathlib.Path(args.netlist)
    out = pathlib.Path(args.out)
    netlist_dir = out / "netlists"
    netlist_dir.mkdir(parents=True, exist_ok=True)
    print(f"pnr_blocks: reading {netlist}")
    modules = read_netlist(netlist)
    if args.top not in modules:
        raise SystemExit(f"pnr_blocks: no module {args.top} in {netlist}")
    design = Design(modules, read_areas(args.lib))
    problems = []
    notes = []
    rows = []
    laid_signatures = {}

    # Split each block past the limit into its kept children and its glue
    def visit(name, instances):
        cells, macros, area = design.totals(name)
        module = modules[name]
        if cells <= args.limit or name in args.whole or not module.children:
            if cells > args.limit:
                notes.append(f"{name} has {cells} cells and is laid out whole")
            signature = design.signature(name)
            if signature in laid_signatures:
                rows.append([block_name(name), "copy", name, cells, macros, module.port_bits, f"{area:.1f}", "-",
                             laid_signatures[signature], instances])
                return
            block = block_name(name)
            laid_signatures[signature] = block
            target = netlist_dir / f"{block}.v"
            texts = [modules[entry].text for entry in design.below(name)]
            texts[-1] = MODULE_START.sub(lambda match: match.group(0).replace(name, block), texts[-1], 1)
            target.write_text("".join(texts))
            side = die_side(module.port_bits, area)
            rows.append([block, "whole", name, cells, macros, module.port_bits, f"{area:.1f}",
                         side or "-", "-", instances])
            return
        own = module.own_cells(modules)
        if own:
            glue, target = write_glue(design, name, netlist_dir, args.lib)
            glue_module = read_netlist(target)[glue]
            glue_cells = sum(glue_module.cells.values())
            glue_area = sum(count * design.areas.get(cell, 0.0) for cell, count in glue_module.cells.items())
            missing = [cell for cell in glue_module.cells if cell not in design.areas]
            if missing:
                problems.append(f"glue of {name} holds cells without area: {' '.join(missing[:5])}")
            if glue_cells > args.limit:
                notes.append(f"the glue of {name} has {glue_cells} cells and is laid out whole")
            side = die_side(glue_module.port_bits, glue_area)
            rows.append([glue, "glue", name, glue_cells, 0, glue_module.port_bits, f"{glue_area:.1f}",
                         side or "-", "-", instances])
        for child, count in sorted(module.cells.items()):
            if child in modules:
                visit(child, instances * count)

    visit(args.top, 1)

    # Check that the blocks hold every cell of the top
    top_cells = design.totals(args.top)[0]
    covered = 0
    for row in rows:
        if row[1] in ("whole", "copy"):
            covered += row[3] * row[9]
        elif row[1] == "glue":
            covered += modules[row[2]].own_cells(modules) * row[9]
    plan_file = out / "plan.tsv"
    with open(plan_file, "w") as handle:
        handle.write("block\tkind\tmodule\tcells\tmacros\tpins\tarea_um2\tdie_side_um\tsame_as\tinstances\n")
        for row in rows:
            handle.write("\t".join(str(field) for field in row) + "\n")
    for row in rows:
        note = f", same netlist as {row[8]}" if row[1] == "copy" else ""
        note += f", {row[9]} instances" if row[9] > 1 else ""
        side = f", die {row[7]} um by its pins" if row[7] != "-" else ""
        print(f"pnr_blocks: {row[1]} {row[0]}: {row[3]} cells, {row[4]} macros, {row[5]} pins{side}{note}")
    print(f"pnr_blocks: {top_cells} cells in {args.top}, {covered} in the blocks")
    if covered != top_cells:
        problems.append(f"the blocks hold {covered} of the {top_cells} cells of {args.top}")
    for note in notes:
        print(f"pnr_blocks: past {args.limit} cells: {note}")
    for problem in problems:
        print(f"pnr_blocks: FAIL {problem}")
    print(f"pnr_blocks: plan in {plan_file}")
    return 1 if problems else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", help="synthesized netlist with the kept modules")
    parser.add_argument("top", help="top module of the netlist")
    parser.add_argument("out", help="folder for the plan and the block netlists")
    parser.add_argument("--limit", type=int, default=40000, help="most cells of a block laid out whole")
    parser.add_argument("--whole", nargs="*", default=[], help="modules laid out whole at any size")
    parser.add_argument("--lib", action="append", default=[], help="Liberty file, for the cell areas")
    args = parser.parse_args()
    return plan(args)


if __name__ == "__main__":
    sys.exit(main())
