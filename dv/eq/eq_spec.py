import os
import re

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
SPEC = os.path.join(ROOT, "doc", "datapath", "eq.rst")

MODULATIONS = ["QPSK", "16-QAM", "32-QAM", "64-QAM", "128-QAM", "256-QAM", "512-QAM", "1024-QAM"]


def list_tables(text):
    """Every list-table of the text as rows of cell strings, the header row first."""
    tables = []
    for block in re.split(r"\n\.\. list-table::", text)[1:]:
        rows = []
        for line in block.split("\n")[1:]:
            if line.strip() == "" and rows:
                break
            cell = re.match(r"\s+(\* )?- (.*)$", line)
            if cell is None:
                continue
            if cell.group(1):
                rows.append([])
            rows[-1].append(cell.group(2).strip())
        tables.append(rows)
    return tables


def table_with_header(text, header):
    found = [rows for rows in list_tables(text) if rows and rows[0] == header]
    if len(found) != 1:
        raise ValueError(f"{SPEC}: {len(found)} tables with header {header}")
    return found[0][1:]


def read_spec():
    """The start taps and the constants by modulation as eq.rst gives them."""
    with open(SPEC) as handle:
        text = handle.read()

    rows = table_with_header(text, ["Tap k", "w_r, Q2.22 stored", "At the multipliers, Q2.14"])
    start_taps = [None] * len(rows)
    for tap, stored, multiplier in rows:
        start_taps[int(tap)] = int(stored)
        if int(stored) >> 8 != int(multiplier):
            raise ValueError(f"{SPEC}: start tap {tap} disagrees with its value at the multipliers")
    if None in start_taps or len(start_taps) != 16:
        raise ValueError(f"{SPEC}: start tap table is not taps 0 to 15")

    cma_growth = [None] * len(MODULATIONS)
    leak_growth = [None] * len(MODULATIONS)
    for name, cma, leak in table_with_header(text, ["Modulation", "m_c", "m_l"]):
        cma_growth[MODULATIONS.index(name)] = int(cma)
        leak_growth[MODULATIONS.index(name)] = int(leak)
    if None in cma_growth:
        raise ValueError(f"{SPEC}: growth table misses a modulation")
    if "``max(min(c + m_c, 15), 0)``" not in text or "``lk(w) = rnd(w, 6 + L + m_l)``" not in text:
        raise ValueError(f"{SPEC}: CMA step or leakage rule not found")
    dd_defaults = [None] * len(MODULATIONS)
    dfe_fast = [None] * len(MODULATIONS)
    for name, ffe, dfe, fine, fast in table_with_header(
            text, ["Modulation", "Default f", "Default g", "Default r", "Fast v"]):
        dd_defaults[MODULATIONS.index(name)] = (int(ffe), int(dfe), int(fine))
        dfe_fast[MODULATIONS.index(name)] = int(fast)
    if None in dd_defaults:
        raise ValueError(f"{SPEC}: DD default table misses a modulation")
    found = re.search(r"A CMA or gated job sets the fast count to ([0-9,]+)", text)
    if found is None:
        raise ValueError(f"{SPEC}: fast count rule not found")
    fast_jobs = int(found.group(1).replace(",", ""))
    return start_taps, cma_growth, leak_growth, dd_defaults, dfe_fast, fast_jobs, read_mma(text)


def read_mma(text):
    """R1, the DFE shift of EQ_MMA and the taps and shift of the selection flag."""
    found = re.search(r"with R1 = ([0-9]+)", text)
    if found is None:
        raise ValueError(f"{SPEC}: R1 of the multimodulus error not found")
    modulus = int(found.group(1))
    if "``u = sat(rnd(v^2 - R1, 15), 16)``" not in text or \
            "``e_mma = sat(rnd(v * u, 15), 16)``" not in text:
        raise ValueError(f"{SPEC}: multimodulus error rule not found")
    rows = table_with_header(text, ["Mode", "s", "mu_s", "e_d", "mu_d"])
    mma = [row for row in rows if row[0] == "``EQ_MMA``"]
    if len(mma) != 1 or mma[0][3] != "e_mma":
        raise ValueError(f"{SPEC}: stored errors of EQ_MMA not found")
    found = re.search(r"s\[10\] = (-?[0-9]+) and s\[12\] = (-?[0-9]+)", text)
    rule = re.search(r"``d\[12\] > trunc\(m8, ([0-9]+)\)`` and\s+``d\[12\] > 2 d\[10\]``",
                     text)
    if found is None or rule is None:
        raise ValueError(f"{SPEC}: selection flag rule not found")
    return {"modulus": modulus, "dfe_step": int(mma[0][4]),
            "start": {10: int(found.group(1)), 12: int(found.group(2))},
            "shift": int(rule.group(1))}


START_TAPS, CMA_GROWTH, LEAK_GROWTH, DD_DEFAULTS, DFE_FAST, FAST_JOBS, MMA = read_spec()
