"""Front-end conditioning of the input samples: DC removal, then the AGC gain held fixed."""

import numpy as np

SAMPLE_MIN = -2048
SAMPLE_MAX = 2047
DC_FRACTION = 16
UNITY_GAIN = 256


def sat12(value):
    return np.clip(value, SAMPLE_MIN, SAMPLE_MAX)


class DcRemoval:
    """Estimate of one component, with DC_FRACTION fraction bits, cleared by reset."""

    def __init__(self):
        self.estimate = 0

    def run(self, x, shift):
        """Outputs for the samples x, with DC_CTRL.SHIFT in force on each (a scalar or one per sample)."""
        x = np.asarray(x, dtype=np.int64)
        shifts = np.broadcast_to(np.asarray(shift, dtype=np.int64), x.shape)
        out = np.empty_like(x)
        estimate = self.estimate
        for n, (value, s) in enumerate(zip(x.tolist(), shifts.tolist())):
            if s == 0:
                estimate = 0
                out[n] = value
                continue
            out[n] = min(max(value - (estimate >> DC_FRACTION), SAMPLE_MIN), SAMPLE_MAX)
            estimate += ((value << DC_FRACTION) - estimate) >> s
        self.estimate = estimate
        return out


def apply_gain(y, gain):
    """AGC output for the DC-removed samples y at the gain in force (8 fraction bits)."""
    y = np.asarray(y, dtype=np.int64)
    return sat12((y * np.asarray(gain, dtype=np.int64) + UNITY_GAIN // 2) >> 8)


class Front:
    """Both components from reset, with the AGC disabled so that the gain is AGC_CTRL.GAIN_INIT."""

    def __init__(self):
        self.dc_i = DcRemoval()
        self.dc_q = DcRemoval()

    def run(self, xi, xq, shift, gain=UNITY_GAIN):
        yi = self.dc_i.run(xi, shift)
        yq = self.dc_q.run(xq, shift)
        return apply_gain(yi, gain), apply_gain(yq, gain)

    def remove_dc(self, xi, xq, shift):
        return self.dc_i.run(xi, shift), self.dc_q.run(xq, shift)


def gain_bounds(y, z):
    """Integer gains from 0 to 4095 that take each y to its z, as (low, high) per sample; empty where low > high.

    A sample at a rail bounds the gain on one side only. A zero y allows every gain when z is zero and none
    otherwise.
    """
    y = np.asarray(y, dtype=np.int64)
    z = np.asarray(z, dtype=np.int64)
    big = 1 << 40
    # y * G must lie in [256 z_low - 128, 256 z_high + 127]
    z_low = np.where(z == SAMPLE_MIN, -big, z)
    z_high = np.where(z == SAMPLE_MAX, big, z)
    product_low = UNITY_GAIN * z_low - UNITY_GAIN // 2
    product_high = UNITY_GAIN * z_high + UNITY_GAIN // 2 - 1
    low = np.zeros_like(y)
    high = np.full_like(y, 4095)
    positive = y > 0
    negative = y < 0
    safe = np.where(y == 0, 1, y)
    # ceiling and floor of the quotients, with the sign of y deciding which bound is which
    low = np.where(positive, np.maximum(low, -((-product_low) // safe)), low)
    high = np.where(positive, np.minimum(high, product_high // safe), high)
    low = np.where(negative, np.maximum(low, -((-product_high) // safe)), low)
    high = np.where(negative, np.minimum(high, product_low // safe), high)
    zero_bad = (y == 0) & (z != 0)
    low = np.where(zero_bad, 1, low)
    high = np.where(zero_bad, 0, high)
    return low, high


def gain_runs(y_i, y_q, z_i, z_q):
    """Split the samples into the fewest runs that one fixed gain can explain.

    Returns a list of (first, end, low, high): samples first to end - 1 and the gains that explain all of them.
    """
    low_i, high_i = gain_bounds(y_i, z_i)
    low_q, high_q = gain_bounds(y_q, z_q)
    low = np.maximum(low_i, low_q).tolist()
    high = np.minimum(high_i, high_q).tolist()
    runs = []
    first = 0
    run_low, run_high = 0, 4095
    for n, (a, b) in enumerate(zip(low, high)):
        new_low, new_high = max(run_low, a), min(run_high, b)
        if new_low > new_high:
            runs.append((first, n, run_low, run_high))
            first = n
            new_low, new_high = a, b
        run_low, run_high = new_low, new_high
    if first < len(low):
        runs.append((first, len(low), run_low, run_high))
    return runs
