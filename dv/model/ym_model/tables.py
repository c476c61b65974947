# Code tables and layer order

import functools
import importlib.util
from pathlib import Path

import numpy as np
from py3gpp.nrLDPCEncode import _load_basegraph

# Lifting-size sets of TS 38.212 Table 5.3.2-1, by set index
LIFT_SETS = (
    (2, 4, 8, 16, 32, 64, 128, 256),
    (3, 6, 12, 24, 48, 96, 192, 384),
    (5, 10, 20, 40, 80, 160, 320),
    (7, 14, 28, 56, 112, 224),
    (9, 18, 36, 72, 144, 288),
    (11, 22, 44, 88, 176, 352),
    (13, 26, 52, 104, 208),
    (15, 30, 60, 120, 240),
)
LIFT_SIZES = tuple(sorted(z for s in LIFT_SETS for z in s))
ZC_LIMIT = 384

ROWS = {1: 46, 2: 42}
COLS = {1: 68, 2: 52}
INFO_COLS = {1: 22, 2: 10}
KERNEL_COLS = {1: 26, 2: 14}
CORE_ROWS = 4
N_COLS = {1: 66, 2: 50}
KCB = {1: 8448, 2: 3840}
# rv to n of k0 = floor(n Ncb / N) Zc
K0_FACTOR = {1: (0, 17, 33, 56), 2: (0, 13, 25, 43)}

GEN_DIR = Path(__file__).resolve().parents[3] / "rtl" / "gen"


def set_index(zc):
    for index, sizes in enumerate(LIFT_SETS):
        if zc in sizes:
            return index
    raise ValueError(f"{zc} is not a lifting size")


@functools.lru_cache(maxsize=None)
def base_graph(bg, ils):
    """Shift values V of the base graph for one set, -1 where no circulant."""
    return _load_basegraph(ils, bg).astype(np.int64)


@functools.lru_cache(maxsize=None)
def shifts(bg, zc):
    """Base graph with every shift reduced modulo Zc."""
    table = base_graph(bg, set_index(zc)).copy()
    table[table >= 0] %= zc
    return table


@functools.lru_cache(maxsize=None)
def row_columns(bg):
    """Columns of each row in ascending order (same for every set)."""
    table = base_graph(bg, 0)
    return tuple(tuple(int(c) for c in np.nonzero(table[r] >= 0)[0]) for r in range(ROWS[bg]))


def ext_column(bg, row):
    """Base-graph column of the degree-one parity of an extension row."""
    return INFO_COLS[bg] + row


def ext_cb_column(bg, row):
    """Circular-buffer column of an extension row's parity."""
    return ext_column(bg, row) - 2


@functools.lru_cache(maxsize=None)
def _generated_tables():
    path = GEN_DIR / "ym_tables.py"
    if not path.exists():
        return None
    spec = importlib.util.spec_from_file_location("ym_tables", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    if not hasattr(module, "layer_order"):
        return None
    return module


CORE_ORDER = {1: (1, 0, 2, 3), 2: (1, 0, 2, 3)}


def default_layer_order(bg, active_ext):
    """Core rows first, then active extension rows in ascending order."""
    return list(CORE_ORDER[bg]) + sorted(int(r) for r in active_ext)


def layer_order(bg, active_ext, source="auto"):
    """Rows of one full iteration in issue order.

    The generated constant table of the RTL is used when it is present, so
    the model follows the order the hardware is built with.
    """
    if source != "default":
        module = _generated_tables()
        if module is not None:
            active = sorted(int(r) for r in active_ext)
            order = [int(r) for r in module.layer_order(bg - 1, active)]
            if sorted(order[:CORE_ROWS]) != list(range(CORE_ROWS)) or sorted(order[CORE_ROWS:]) != active:
                raise ValueError(f"generated layer order {order} does not cover rows 0-3 then {active}")
            return order
        if source == "generated":
            raise FileNotFoundError("no generated layer-order table")
    return default_layer_order(bg, active_ext)


def core_order(bg, source="auto"):
    """Rows of a pre-iteration: the core rows in the order of a full iteration."""
    return [r for r in layer_order(bg, [], source) if r < CORE_ROWS]
