"""Constants shared by the top-level testbench's vector generators."""

# Engines per build, by name and by S
BUILDS = {"large": 8, "small": 2, "8": 8, "2": 2}

# Frame marker that the top-level tests program
MARKER = 0x034776C7272895B0


def write(path, lines):
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def wire(symbols, erased=None):
    """Two hex digits a symbol, bit 6 marks an erasure."""
    if erased is None:
        erased = [False] * len(symbols)
    return ["%02x" % ((int(s) & 0x3f) | (0x40 if e else 0)) for s, e in zip(symbols, erased)]
