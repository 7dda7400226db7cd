#!/usr/bin/env python3
"""Generate the decoder code table and the layer schedule from the py3gpp base graphs.

The layer, read and write orders are chosen with a cycle model of the decoder
core pipeline, and the predicted cycles for a full BG1 block are printed.
"""

import argparse
import importlib
import pathlib
import random
import sys

import numpy as np

COMMAND = "python3 scripts/gen_code_rom.py (make code-rom)"
INFO_COLS = {1: 22, 2: 10}
CORE_LAYERS = 4
SEED = 1
LAYER_MOVES = 2500
COLUMN_MOVES = 5000

# pipeline of uln_dec_core, in cycles
Q_SLOTS = 32
RESULT_QUEUE_DEPTH = 4
DRAIN_AFTER_LAST_READ = 2  # drain may start its first write position this many cycles after the last read
DRAIN_TO_WRITE = 5  # write position leaves the drain sequencer, APP and sign write this many cycles later
SLOT_FREE_DELAY = 3  # Q slot read by the drain is allocated again this many cycles after the sequencer
CREDIT_DELAY = 4  # result queue entry taken by the drain is reused this many cycles after the sequencer
RESULT_SKEW = 3  # drain start this many cycles after the last read would catch the result in flight

# fixed block overhead: start handshake to the first read (setup, layer walk and the read
# pipeline), and last write to the result (flush, unload of one column per cycle, crc, verdict)
START_TO_FIRST_READ = 22
LAST_WRITE_TO_RESULT = 17

# uln_enc_steps has no hazard check: a step may read a parity column only this many steps
# after the last step of the job that writes it (uln_enc_core checks the value against its pipeline)
ENC_PARITY_READ_GAP = 4


def load_code():
    encode = importlib.import_module("py3gpp.nrLDPCEncode")
    dlsch = importlib.import_module("py3gpp.nrDLSCHInfo")
    sets = dlsch.getZarray()
    graphs = {}
    for bg in (1, 2):
        mats = [np.asarray(encode._load_basegraph(i_ls, bg)) for i_ls in range(len(sets))]
        rows, cols = mats[0].shape
        layers = []
        for row in range(rows):
            edges = []
            for col in range(cols):
                if mats[0][row, col] >= 0:
                    edges.append((col, [int(m[row, col]) for m in mats]))
            layers.append(edges)
        graphs[bg] = {"rows": rows, "cols": cols, "layers": layers}
    lifts = []
    for set_idx, sizes in enumerate(sets):
        a = sizes[0]
        for zc in sizes:
            j = (zc // a).bit_length() - 1
            assert a << j == zc
            lifts.append((zc, set_idx, a, j))
    lifts.sort()
    return graphs, lifts


def check_code(graphs, lifts):
    assert len(lifts) == 51
    for bg, graph in graphs.items():
        core = {e[0] for layer in graph["layers"][:CORE_LAYERS] for e in layer}
        # the unload reads information columns from the APP memory only
        assert all(c in core for c in range(INFO_COLS[bg]))
        for layer in graph["layers"]:
            assert 3 <= len(layer) <= 19
            for _, shifts in layer:
                assert all(0 <= v < 512 for v in shifts)


def simulate(order, read, write, sweeps, slots=Q_SLOTS, depth=RESULT_QUEUE_DEPTH):
    """Cycle of the last APP write when the first column is read in cycle 0.

    Reads issue one per cycle in layer order and each layer's read order. A read
    of a column whose write is pending waits for that write and is forwarded in
    the cycle of the write. Each read takes a Q slot, and each layer takes a
    result queue entry at its first read. The drain takes layers in order and
    writes one column per cycle in the write order.
    """
    cycle = -1
    allocated = 0
    slot_free = []
    drain_start = []
    write_cycle = {}
    drain_end = -(1 << 30)
    for _ in range(sweeps):
        for layer in order:
            for position, col in enumerate(read[layer]):
                t = cycle + 1
                t = max(t, write_cycle.get(col, t))
                if allocated >= slots:
                    t = max(t, slot_free[allocated - slots])
                if position == 0 and len(drain_start) >= depth:
                    t = max(t, drain_start[len(drain_start) - depth] + CREDIT_DELAY)
                cycle = t
                allocated += 1
                write_cycle[col] = 1 << 30
            start = max(cycle + DRAIN_AFTER_LAST_READ, drain_end)
            if start == cycle + RESULT_SKEW:
                start += 1
            drain_start.append(start)
            for position, col in enumerate(write[layer]):
                write_cycle[col] = start + position + DRAIN_TO_WRITE
                slot_free.append(start + position + SLOT_FREE_DELAY)
            drain_end = start + len(write[layer])
    return drain_end - 1 + DRAIN_TO_WRITE


def block_cycles(schedule, sweeps, info_cols):
    order, read, write = schedule
    return START_TO_FIRST_READ + simulate(order, read, write, sweeps) + LAST_WRITE_TO_RESULT + info_cols


def fix_write(read, write):
    # a column must reach the Q buffer before the drain reads it back
    degree = len(read)
    position = {c: i for i, c in enumerate(read)}
    rest = list(write)
    out = []
    for p in range(degree):
        for c in rest:
            if degree - 1 - position[c] + p >= 2:
                rest.remove(c)
                out.append(c)
                break
    return out


def write_ok(read, write):
    degree = len(read)
    position = {c: i for i, c in enumerate(read)}
    return all(degree - 1 - position[c] + p >= 2 for p, c in enumerate(write))


def column_orders(cols, order):
    sets = [set(c) for c in cols]
    count = len(order)
    write = {layer: list(cols[layer]) for layer in order}
    read = {}
    for _ in range(2):
        # columns written by the previous layer are read last, in its write order
        for i, layer in enumerate(order):
            prev = order[i - 1]
            following = order[(i + 1) % count]
            shared = [c for c in write[prev] if c in sets[layer]]
            own = sorted((c for c in cols[layer] if c not in sets[prev]),
                         key=lambda c: (c not in sets[following], c))
            read[layer] = own + shared
        # columns the next layer reads are written first
        for i, layer in enumerate(order):
            following = order[(i + 1) % count]
            first = [c for c in read[layer] if c in sets[following]]
            rest = [c for c in read[layer] if c not in sets[following]]
            write[layer] = fix_write(read[layer], first + rest)
    return [read[layer] for layer in range(len(cols))], [write[layer] for layer in range(len(cols))]


def search_schedule(graph, sweeps):
    cols = [[e[0] for e in layer] for layer in graph["layers"]]
    rows = graph["rows"]
    rng = random.Random(SEED)
    order = list(range(rows))
    read, write = column_orders(cols, order)
    best = simulate(order, read, write, sweeps)
    for _ in range(LAYER_MOVES):
        a, b = rng.randrange(rows), rng.randrange(rows)
        if a == b:
            continue
        trial = list(order)
        trial[a], trial[b] = trial[b], trial[a]
        trial_read, trial_write = column_orders(cols, trial)
        cycles = simulate(trial, trial_read, trial_write, sweeps)
        if cycles <= best:
            best, order, read, write = cycles, trial, trial_read, trial_write
    for _ in range(COLUMN_MOVES):
        layer = rng.randrange(rows)
        target = read if rng.randrange(2) == 0 else write
        a, b = rng.randrange(len(cols[layer])), rng.randrange(len(cols[layer]))
        if a == b:
            continue
        saved = target[layer]
        trial = list(saved)
        trial[a], trial[b] = trial[b], trial[a]
        target[layer] = trial
        if write_ok(read[layer], write[layer]):
            cycles = simulate(order, read, write, sweeps)
            if cycles <= best:
                best = cycles
                continue
        target[layer] = saved
    return order, read, write


def encoder_program(graph, bg, lifts):
    """Encoder steps in issue order: (edge, aligned to the first parity column, last, parity column).

    Every parity column is the XOR of the rotated columns of one job. The first
    core parity column sums the information part of the four core rows, each
    circulant rotated back by the odd shift. The other three follow from core
    rows 0 to 2, and each extension column from its own row.
    """
    kb = INFO_COLS[bg]
    layers = graph["layers"]
    bases = [sum(len(layer) for layer in layers[:l]) for l in range(len(layers))]

    def zero_shift(shifts):
        return all(v == 0 for v in shifts)

    # core rows: nothing past the core parity, columns kb + 1 to kb + 3 form the double diagonal
    for row in range(CORE_LAYERS):
        cols = {c: shifts for c, shifts in layers[row]}
        assert max(cols) < kb + CORE_LAYERS
        for col in range(kb + 1, kb + CORE_LAYERS):
            assert (col in cols) == (row in (col - kb - 1, col - kb))
            assert col not in cols or zero_shift(cols[col])

    # the circulant of column kb whose shift appears an odd number of times, the same row at every lifting size
    odd_rows = set()
    for zc, set_idx, _, _ in lifts:
        shifts = {row: dict(layers[row])[kb][set_idx] % zc for row in range(CORE_LAYERS) if kb in dict(layers[row])}
        values = list(shifts.values())
        odd = [row for row, v in shifts.items() if values.count(v) % 2 == 1]
        assert len(odd) == 1
        odd_rows.add(odd[0])
    assert len(odd_rows) == 1
    odd_row = odd_rows.pop()
    odd_edge = bases[odd_row] + [c for c, _ in layers[odd_row]].index(kb)

    jobs = [([(bases[row] + i) for row in range(CORE_LAYERS) for i, (c, _) in enumerate(layers[row]) if c < kb],
             True, kb)]
    for row in range(CORE_LAYERS - 1):
        jobs.append(([bases[row] + i for i, (c, _) in enumerate(layers[row]) if c <= kb + row], False, kb + row + 1))
    for row in range(CORE_LAYERS, len(layers)):
        edges = layers[row]
        assert edges[-1][0] == kb + row and zero_shift(edges[-1][1])
        assert all(c < kb + CORE_LAYERS for c, _ in edges[:-1])
        jobs.append(([bases[row] + i for i in range(len(edges) - 1)], False, kb + row))

    edge_col = [c for layer in layers for c, _ in layer]
    steps = []
    written = {}
    for edges, aligned, dest in jobs:
        for position, edge in enumerate(edges):
            col = edge_col[edge]
            assert col not in written or len(steps) - written[col] >= ENC_PARITY_READ_GAP
            last = position == len(edges) - 1
            steps.append((edge, aligned, last, dest if last else 0))
        written[dest] = len(steps) - 1
    return odd_edge, steps


def natural_schedule(graph):
    cols = [[e[0] for e in layer] for layer in graph["layers"]]
    order = list(range(graph["rows"]))
    return order, cols, [fix_write(c, c) for c in cols]


def sv_array(values, per_line=16):
    items = [str(v) for v in values]
    lines = [", ".join(items[i:i + per_line]) for i in range(0, len(items), per_line)]
    return "'{\n      " + ",\n      ".join(lines) + "\n  }"


def write_package(path, graphs, lifts, schedules, predicted, programs):
    out = [f"// generated by {COMMAND}, do not edit",
           "package uln_code_rom_pkg;",
           "",
           "  // not every build reads every table",
           "  /* verilator lint_off UNUSEDPARAM */",
           "",
           "  // lifting sizes in ascending order, Zc = a * 2^j",
           f"  localparam int unsigned NUM_LIFT = {len(lifts)};",
           f"  localparam logic [8:0] LIFT_ZC [NUM_LIFT] = {sv_array([l[0] for l in lifts])};",
           f"  localparam logic [2:0] LIFT_SET [NUM_LIFT] = {sv_array([l[1] for l in lifts])};",
           f"  localparam logic [3:0] LIFT_A [NUM_LIFT] = {sv_array([l[2] for l in lifts])};",
           f"  localparam logic [2:0] LIFT_J [NUM_LIFT] = {sv_array([l[3] for l in lifts])};",
           "",
           "  // pipeline sizes the schedule was chosen for",
           f"  localparam int unsigned SCHED_Q_SLOTS = {Q_SLOTS};",
           f"  localparam int unsigned SCHED_RESULT_DEPTH = {RESULT_QUEUE_DEPTH};",
           f"  localparam int unsigned PREDICTED_BG1_CYCLES = {predicted};",
           "",
           "  // encoder steps between a parity column's last step and its first read",
           f"  localparam int unsigned ENC_PARITY_READ_GAP = {ENC_PARITY_READ_GAP};",
           ""]
    for bg in (1, 2):
        graph = graphs[bg]
        order, read, write = schedules[bg]
        name = f"BG{bg}"
        layers = graph["layers"]
        degrees = [len(layer) for layer in layers]
        bases = [sum(degrees[:l]) for l in range(graph["rows"])]
        edge_of = [{e[0]: bases[l] + i for i, e in enumerate(layer)} for l, layer in enumerate(layers)]
        read_edge = [edge_of[l][c] for l in range(graph["rows"]) for c in read[l]]
        write_edge = [edge_of[l][c] for l in range(graph["rows"]) for c in write[l]]
        write_index = [0] * len(write_edge)
        for index, edge in enumerate(write_edge):
            write_index[edge] = index
        out += [f"  // base graph {bg}, edges numbered by layer and ascending column",
                f"  localparam int unsigned {name}_LAYERS = {graph['rows']};",
                f"  localparam int unsigned {name}_EDGES = {sum(degrees)};",
                f"  localparam logic [5:0] {name}_ORDER [{name}_LAYERS] = {sv_array(order)};",
                f"  localparam logic [4:0] {name}_ORDER_DEGREE [{name}_LAYERS] = "
                f"{sv_array([degrees[l] for l in order])};",
                f"  localparam logic [8:0] {name}_ORDER_BASE [{name}_LAYERS] = "
                f"{sv_array([bases[l] for l in order])};",
                f"  localparam logic [4:0] {name}_DEGREE [{name}_LAYERS] = {sv_array(degrees)};",
                f"  localparam logic [8:0] {name}_EDGE_BASE [{name}_LAYERS] = {sv_array(bases)};",
                f"  localparam logic [6:0] {name}_EDGE_COL [{name}_EDGES] = "
                f"{sv_array([e[0] for layer in layers for e in layer])};",
                f"  localparam logic [4:0] {name}_EDGE_RANK [{name}_EDGES] = "
                f"{sv_array([i for layer in layers for i in range(len(layer))])};",
                f"  localparam logic [8:0] {name}_READ_EDGE [{name}_EDGES] = {sv_array(read_edge)};",
                f"  localparam logic [8:0] {name}_WRITE_EDGE [{name}_EDGES] = {sv_array(write_edge)};",
                f"  localparam logic [8:0] {name}_EDGE_WRITE_INDEX [{name}_EDGES] = {sv_array(write_index)};"]
        shifts = ["'{" + ", ".join(str(v) for v in e[1]) + "}" for layer in layers for e in layer]
        rows = ",\n      ".join(", ".join(shifts[i:i + 4]) for i in range(0, len(shifts), 4))
        num_sets = len(layers[0][0][1])
        out += [f"  localparam logic [8:0] {name}_EDGE_SHIFT [{name}_EDGES][{num_sets}] = '{{\n      {rows}\n  }};", ""]
        odd_edge, steps = programs[bg]
        out += [f"  // base graph {bg} encoder steps, the parity column given at the last step of each job",
                f"  localparam int unsigned {name}_ENC_STEPS = {len(steps)};",
                f"  localparam logic [8:0] {name}_ENC_ODD_EDGE = {odd_edge};",
                f"  localparam logic [8:0] {name}_ENC_EDGE [{name}_ENC_STEPS] = {sv_array([s[0] for s in steps])};",
                f"  localparam logic {name}_ENC_ALIGN [{name}_ENC_STEPS] = "
                f"{sv_array([int(s[1]) for s in steps], 32)};",
                f"  localparam logic {name}_ENC_LAST [{name}_ENC_STEPS] = {sv_array([int(s[2]) for s in steps], 32)};",
                f"  localparam logic [6:0] {name}_ENC_DEST [{name}_ENC_STEPS] = {sv_array([s[3] for s in steps])};",
                ""]
    out += ["  /* verilator lint_on UNUSEDPARAM */", "", "endpackage"]
    path.write_text("\n".join(out) + "\n")


def write_schedule(path, graphs, schedules, predicted):
    out = [f"# generated by {COMMAND}, do not edit",
           f"# predicted cycles, BG1 Zc 384, 46 layers, 8 iterations, early termination off: {predicted}"]
    for bg in (1, 2):
        order, read, write = schedules[bg]
        out.append(f"bg {bg} layers " + " ".join(str(l) for l in order))
        for l in range(graphs[bg]["rows"]):
            out.append(f"bg {bg} layer {l} read " + " ".join(map(str, read[l]))
                       + " write " + " ".join(map(str, write[l])))
    path.write_text("\n".join(out) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out-dir", default="rtl/core")
    parser.add_argument("--natural", action="store_true", help="natural orders, no search")
    args = parser.parse_args()
    graphs, lifts = load_code()
    check_code(graphs, lifts)
    schedules = {}
    for bg in (1, 2):
        if args.natural:
            schedules[bg] = natural_schedule(graphs[bg])
        else:
            schedules[bg] = search_schedule(graphs[bg], 8)
    natural = block_cycles(natural_schedule(graphs[1]), 8, INFO_COLS[1])
    predicted = block_cycles(schedules[1], 8, INFO_COLS[1])
    for depth in (2, 3, 4, 6):
        order, read, write = schedules[1]
        print(f"result queue depth {depth}: schedule {simulate(order, read, write, 8, depth=depth)} cycles")
    print(f"BG1 Zc 384, 46 layers, 8 iterations, early termination off: natural orders {natural} cycles, "
          f"generated orders {predicted} cycles per block")
    order, read, write = schedules[2]
    print(f"BG2, 42 layers, 8 iterations: {block_cycles(schedules[2], 8, INFO_COLS[2])} cycles per block")
    out_dir = pathlib.Path(args.out_dir)
    programs = {bg: encoder_program(graphs[bg], bg, lifts) for bg in (1, 2)}
    for bg in (1, 2):
        print(f"BG{bg} encoder: {len(programs[bg][1])} steps per block")
    write_package(out_dir / "uln_code_rom_pkg.sv", graphs, lifts, schedules, predicted, programs)
    write_schedule(out_dir / "uln_code_schedule.txt", graphs, schedules, predicted)
    return 0


if __name__ == "__main__":
    sys.exit(main())
