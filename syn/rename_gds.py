# ============================================================================
# rename_gds.py : rename the top cell of a hard macro layout
# ============================================================================

import sys

import klayout.db

source, old_name, new_name, target = sys.argv[1:5]

layout = klayout.db.Layout()
layout.read(source)
cell = layout.cell(old_name)
if cell is None:
    sys.exit(f"rename_gds: no cell {old_name} in {source}")
cell.name = new_name
layout.write(target)
