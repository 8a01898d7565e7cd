#!/usr/bin/env python3
# ============================================================================
# sram_gds.py : one GDS library of the SRAM macros
# ============================================================================
"""Usage: sram_gds.py LIBRARY_GDS MACRO_GDS [MACRO_GDS ...]"""

import hashlib
import sys

import klayout.db as db


# Digest of a cell's shapes and placed children, blind to cell names
def cell_digest(layout, cell, memo):
    index = cell.cell_index()
    if index in memo:
        return memo[index]
    lines = []
    for layer in layout.layer_indexes():
        shapes = sorted(str(shape) for shape in cell.shapes(layer).each())
        if shapes:
            info = layout.get_info(layer)
            lines.append(f"{info.layer}/{info.datatype} " + ";".join(shapes))
    lines.sort()
    children = []
    for instance in cell.each_inst():
        array = instance.cell_inst
        child = cell_digest(layout, layout.cell(array.cell_index), memo)
        children.append(f"{child} {array.cplx_trans} {array.a} {array.b} {array.na} {array.nb}")
    lines.extend(sorted(children))
    memo[index] = hashlib.sha1("\n".join(lines).encode()).hexdigest()
    return memo[index]


# The macro files of the kit share cell names, some with other content.
# Reading them into one layout as they are would add the second copy of a
# shared cell to the first, so a shared cell is renamed instead, and every
# macro keeps the cells of its own file.
def main(argv):
    if len(argv) < 3:
        print(__doc__.strip(), file=sys.stderr)
        return 2
    output, inputs = argv[1], argv[2:]

    library = db.Layout()
    options = db.LoadLayoutOptions()
    options.cell_conflict_resolution = db.LoadLayoutOptions.RenameCell
    sources = []
    for path in inputs:
        own = db.Layout()
        own.read(path)
        if sources and own.dbu != library.dbu:
            print(f"sram_gds: {path} has a database unit of {own.dbu}, not {library.dbu}")
            return 1
        library.read(path, options)
        sources.append((path, own))

    # Each macro as in its own file
    memo = {}
    faults = 0
    for path, own in sources:
        for top in own.top_cells():
            cell = library.cell(top.name)
            if cell is None or cell_digest(library, cell, memo) != cell_digest(own, top, {}):
                print(f"sram_gds: {top.name} of {path} differs in the library")
                faults += 1
    if faults:
        return 1

    library.write(output)
    print(f"sram_gds: {output} holds {len(sources)} files in {library.cells()} cells")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
