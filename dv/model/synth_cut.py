# =============================================================================
# synth_cut.py : small synthetic CUT with a known capture function
# =============================================================================
"""Stands in for the stitched fixture netlist in the model self-tests.

It has the interface of CutSim: a chains dictionary in the layout of
chains.json and capture(state, pulses, pins) on a [flops, patterns] array.
"""

import numpy as np

NUM_CHANNELS = 128


def synth_chains(max_len, unused=(5, 77, 126)):
    channels = []
    for c in range(NUM_CHANNELS):
        if c in unused:
            continue
        length = max_len - (c * 7) % max(max_len // 2, 1)
        if c % 31 == 3:
            length = 1
        flops = [f"c{c}_f{j}" for j in range(length)]
        channels.append({"channel": c, "domain": c % 4, "flops": flops})
    return {"channels": channels, "unused": list(unused), "shift_len": max_len}


class SynthCut:
    """Every flop of the pulsed domain takes a function of flops and pins."""

    def __init__(self, max_len=32, unused=(5, 77, 126)):
        self.chains = synth_chains(max_len, unused)
        domains = []
        for chain in self.chains["channels"]:
            domains += [chain["domain"]] * len(chain["flops"])
        self.flop_domain = np.array(domains)
        self.num_scan_flops = len(domains)

    def capture(self, state, pulses, pins=None):
        state = np.array(state, dtype=bool)
        n, npat = state.shape
        pins = pins or {}
        xb_rnd = np.asarray(pins.get("i_xb_rnd", 0), dtype=np.int64) * np.ones(npat, dtype=np.int64)
        tp_en = np.asarray(pins.get("i_tp_en", 0), dtype=np.int64) * np.ones(npat, dtype=np.int64)
        tp_rnd = np.asarray(pins.get("i_tp_rnd", 0), dtype=np.int64) * np.ones(npat, dtype=np.int64)
        index = np.arange(n)
        rnd_bit = (xb_rnd[None, :] >> (index[:, None] % 16)) & 1
        ctl_bit = ((tp_en & tp_rnd)[None, :] >> (index[:, None] % 8)) & 1
        for domain in pulses:
            prev = np.roll(state, 1, axis=0)
            nxt = np.roll(state, -1, axis=0)
            far = np.roll(state, 7, axis=0)
            new = prev ^ (nxt & far) ^ (rnd_bit & (index[:, None] % 5 == 0)).astype(bool)
            new ^= ctl_bit.astype(bool) & (index[:, None] % 3 == 0)
            sel = self.flop_domain == domain
            state[sel] = new[sel]
        return state
