import numpy as np

# MOD code: (levels per axis, corner limit of a cross constellation or None)
MODULATIONS = {
    0: ("qpsk", 2, None),
    1: ("qam16", 4, None),
    2: ("qam32", 6, 3),
    3: ("qam64", 8, None),
    4: ("qam128", 12, 7),
    5: ("qam256", 16, None),
    6: ("qam512", 24, 15),
    7: ("qam1024", 32, None),
}

NAMES = {name: code for code, (name, _, _) in MODULATIONS.items()}


def mod_code(text):
    text = str(text).lower()
    if text in NAMES:
        return NAMES[text]
    if text.isdigit() and int(text) in MODULATIONS:
        return int(text)
    aliases = {"4": 0, "qam4": 0}
    for code, (name, _, _) in MODULATIONS.items():
        aliases[name.replace("qam", "")] = code
    if text in aliases:
        return aliases[text]
    raise ValueError(f"unknown modulation {text}")


def outer_level(code):
    return MODULATIONS[code][1] - 1


def points(code):
    """Odd-level points (I, Q) of the constellation, as an (M, 2) array."""
    _, levels, corner = MODULATIONS[code]
    axis = np.arange(-(levels - 1), levels, 2)
    grid = np.array([(i, q) for i in axis for q in axis])
    if corner is not None:
        outer = (np.abs(grid[:, 0]) > corner) & (np.abs(grid[:, 1]) > corner)
        grid = grid[~outer]
    return grid
