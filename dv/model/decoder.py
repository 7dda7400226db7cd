import dataclasses

import numpy as np

from . import code

APP_MAX = 255
SOFT_MAX = 127
MAG_MAX = 31


@dataclasses.dataclass
class Outcome:
    hard: np.ndarray
    iterations: np.ndarray
    syndrome_ok: np.ndarray
    stop_layer: np.ndarray


def active_layers(bg, top_col, order):
    last = max(code.CORE_LAYERS - 1, top_col - code.INFO_COLS[bg])
    return [layer for layer in order if layer <= last]


def check_node(read, old, offset):
    """One layer over edges on axis 1: returns Q, the new messages and the new APP values."""
    q = np.clip(read - old, -APP_MAX, APP_MAX)

    # two-minimum search with the offset folded in
    mag = np.minimum(np.abs(q), MAG_MAX)
    first = np.argmin(mag, axis=1)[:, None, :]
    min1 = np.take_along_axis(mag, first, axis=1)
    rest = mag.copy()
    np.put_along_axis(rest, first, MAG_MAX + 1, axis=1)
    min2 = rest.min(axis=1, keepdims=True)
    min1 = np.maximum(min1 - offset, 0)
    min2 = np.maximum(min2 - offset, 0)

    # check-to-variable messages and app update
    sign = q < 0
    parity = np.bitwise_xor.reduce(sign, axis=1, keepdims=True)
    edge = np.arange(q.shape[1])[None, :, None]
    new_mag = np.where(edge == first, min2, min1)
    new_msg = np.where(sign ^ parity, -new_mag, new_mag).astype(np.int16)
    new_app = np.clip(q + new_msg, -APP_MAX, APP_MAX).astype(np.int16)
    return q, new_msg, new_app


def decode(chan, g, layers, offset, max_iter, early_term):
    """Layered offset min-sum over a batch of channel banks (blocks x positions).

    chan holds the values the core reads, filler already forced to +127.
    offset may be a scalar or one value per block.
    """
    chan = np.atleast_2d(np.asarray(chan, dtype=np.int16))
    blocks = chan.shape[0]
    app = chan.copy()
    offset = np.broadcast_to(np.asarray(offset, dtype=np.int16), (blocks,))[:, None, None]
    messages = {layer: np.zeros((blocks, g.degree[layer], g.zc), dtype=np.int16) for layer in layers}
    target = len(layers)
    counter = np.zeros(blocks, dtype=np.int64)
    running = np.ones(blocks, dtype=bool)
    iterations = np.zeros(blocks, dtype=np.int64)
    stop_layer = np.full(blocks, -1, dtype=np.int64)

    for sweep in range(max_iter):
        if not running.any():
            break
        iterations[running] = sweep + 1
        for layer in layers:
            if not running.any():
                break
            index = g.layer_index[layer]
            read = app[:, index]

            _, new_msg, new_app = check_node(read, messages[layer], offset)

            # per-layer syndrome and change tracking
            hard = new_app < 0
            check_fail = np.bitwise_xor.reduce(hard, axis=1).any(axis=1)
            changed = (hard != (read < 0)).any(axis=(1, 2))
            counter = np.where(running, np.where(check_fail, 0, np.where(changed, 1, counter + 1)), counter)

            live = running[:, None, None]
            app[:, index] = np.where(live, new_app, read)
            messages[layer] = np.where(live, new_msg, messages[layer])

            if early_term:
                stop = running & (counter >= target)
                stop_layer[stop] = layer
                running &= ~stop

    return Outcome(hard=(app < 0).astype(np.uint8), iterations=iterations,
                   syndrome_ok=counter >= target, stop_layer=stop_layer)
