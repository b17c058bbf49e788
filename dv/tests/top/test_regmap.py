"""Register header against the specification"""

import regmap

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
