import functools
import pathlib
import sys

import numpy as np
from py3gpp.nrDLSCHInfo import getZarray
from py3gpp.nrLDPCEncode import _load_basegraph

REPO_ROOT = pathlib.Path(__file__).resolve().parents[2]
SCHEDULE_FILE = REPO_ROOT / "rtl" / "core" / "uln_code_schedule.txt"

ROWS = {1: 46, 2: 42}
COLS = {1: 68, 2: 52}
INFO_COLS = {1: 22, 2: 10}
KCB = {1: 8448, 2: 3840}
CORE_LAYERS = 4


def lifting_sets():
    return [list(s) for s in getZarray()]


@functools.lru_cache(maxsize=None)
def lifting_sizes():
    return sorted(z for s in lifting_sets() for z in s)


def set_index(zc):
    for index, sizes in enumerate(lifting_sets()):
        if zc in sizes:
            return index
    raise ValueError(f"{zc} is not a lifting size")


@functools.lru_cache(maxsize=None)
def raw_matrix(bg, set_idx):
    # raw coefficients V, -1 where the circulant is absent
    return _load_basegraph(set_idx, bg).astype(np.int64)


class Graph:
    """Lifted code for one base graph and lifting size."""

    def __init__(self, bg, zc):
        self.bg = bg
        self.zc = zc
        self.set_idx = set_index(zc)
        raw = raw_matrix(bg, self.set_idx)
        self.rows, self.cols = raw.shape
        self.kb = INFO_COLS[bg]
        self.present = raw >= 0
        self.shift = np.where(self.present, raw % zc, -1)
        lanes = np.arange(zc)
        self.layer_cols = []
        self.layer_shifts = []
        self.layer_index = []
        for row in range(self.rows):
            cols = np.nonzero(self.present[row])[0]
            shifts = self.shift[row, cols]
            self.layer_cols.append(cols)
            self.layer_shifts.append(shifts)
            # lane z of the layer works on position c Zc + (z + P) mod Zc
            self.layer_index.append(cols[:, None] * zc + (lanes[None, :] + shifts[:, None]) % zc)
        self.degree = np.array([len(c) for c in self.layer_cols])

    def parity_column(self, layer):
        return self.kb + layer

    def syndrome_ok(self, bits):
        bits = np.asarray(bits).reshape(-1)
        for row in range(self.rows):
            if np.bitwise_xor.reduce(bits[self.layer_index[row]], axis=0).any():
                return False
        return True


@functools.lru_cache(maxsize=None)
def graph(bg, zc):
    return Graph(bg, zc)


_order_cache = {}
_warned = set()


def parse_schedule(path):
    orders = {}
    for line in pathlib.Path(path).read_text().splitlines():
        words = line.split()
        if not words or words[0].startswith("#"):
            continue
        if len(words) >= 3 and words[0] == "bg" and words[2] == "layers":
            bg = int(words[1])
            order = [int(w) for w in words[3:]]
            if sorted(order) != list(range(ROWS[bg])):
                raise ValueError(f"{path}: layer order of bg {bg} is not a permutation of 0..{ROWS[bg] - 1}")
            orders[bg] = order
    return orders


def layer_order(bg, path=None):
    path = pathlib.Path(path) if path else SCHEDULE_FILE
    key = (str(path), bg)
    if key in _order_cache:
        return _order_cache[key]
    order = None
    if path.exists():
        order = parse_schedule(path).get(bg)
        if order is None:
            raise ValueError(f"{path} has no layer order for bg {bg}")
    else:
        if key not in _warned:
            bar = "*" * 72
            print(f"{bar}\nWARNING: {path} not found, bg {bg} uses the natural layer order.\n"
                  f"Results made now must be regenerated when the schedule exists.\n{bar}",
                  file=sys.stderr)
            _warned.add(key)
        order = list(range(ROWS[bg]))
    _order_cache[key] = order
    return order


def schedule_source(path=None):
    path = pathlib.Path(path) if path else SCHEDULE_FILE
    return "schedule" if path.exists() else "natural"
