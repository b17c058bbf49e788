"""Register header against the specification"""

import importlib.util
from pathlib import Path

# Load this folder's register map by its path, because the unit tests of
# fol_regs have a module of the same name that pytest may import first
_spec = importlib.util.spec_from_file_location("top_regmap", Path(__file__).with_name("regmap.py"))
regmap = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(regmap)

# The profile shadow is one row of seven words in the specification's table
UNLISTED = {"FOL_REG_PROF_SHADOW"}

# Offsets, array counts, the ID value and counter indices in the two tables
LEAST_VALUES = 60


def test_header_matches_specification():
    """The top-level tests take offsets, counter indices and the ID value from sw/fol_regs.h, so hold it to the
    register map and the counter table of the specification."""
    header = regmap.parse_header()
    spec = regmap.parse_rst()
    print(f"regmap: {len(spec)} values in the specification's tables, {len(header)} in the header", flush=True)
    assert len(spec) >= LEAST_VALUES, f"only {len(spec)} values parsed from the specification's tables"

    # Compare every value the specification gives
    differ = {name: (header.get(name), value) for name, value in spec.items() if header.get(name) != value}
    assert not differ, f"header and specification differ (header, specification): {differ}"

    # Check that the header adds no register
    missing = [name for name in header if name.startswith("FOL_REG_") and name not in spec and name not in UNLISTED]
    assert not missing, f"registers in the header that the specification does not list: {missing}"
    print(f"regmap: {len(spec)} values agree", flush=True)
