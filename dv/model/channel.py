import numpy as np

# mean of a Rayleigh magnitude with unit power
E_A = 0.8862
CHANNEL_LSB = 8
CSI_ONE = 64
# beta with the default offset of 2 gave the lowest frame error rate on both channels
BETA = 0.375


def noise_variance(snr_db):
    # es/n0 per bpsk bit, sigma^2 = n0 / 2
    return 1.0 / (2.0 * 10.0 ** (snr_db / 10.0))


def rayleigh(count, rng):
    return np.sqrt((rng.normal(size=count) ** 2 + rng.normal(size=count) ** 2) / 2.0)


def transmit(bits, kind, snr_db, qm, rng):
    """Received samples y and the per-symbol fading magnitude (ones without fading)."""
    symbols = 1.0 - 2.0 * np.asarray(bits, dtype=np.float64)
    count = len(symbols)
    fade = np.ones(count // qm)
    if kind in ("fading_csi", "fading_nocsi"):
        fade = rayleigh(count // qm, rng)
    amplitude = np.repeat(fade, qm)
    if kind == "noiseless":
        return symbols, fade
    sigma = np.sqrt(noise_variance(snr_db))
    return amplitude * symbols + rng.normal(0.0, sigma, count), fade


class Demapper:
    """8-bit soft symbols and the descriptor scale that give the scaled channel LLR.

    The channel LLR follows 4 beta y (AWGN, and fading without CSI) and
    4 beta y a for a above 1 (fading with CSI), in units of the 3-bit fraction.
    """

    def __init__(self, beta=BETA, gain=32.0):
        self.beta = beta
        self.gain = gain

    def soft_bytes(self, y, kind):
        gain = self.gain * (E_A if kind == "fading_nocsi" else 1.0)
        x = np.clip(np.round(y * gain), -128, 127).astype(np.int8)
        return x.tobytes()

    def scale(self, kind):
        # software folds E[A] into the scale when the demapper weighted by it
        gain = self.gain * (E_A if kind == "fading_nocsi" else 1.0)
        return int(np.clip(np.round(4.0 * self.beta * CHANNEL_LSB * 256.0 / gain), 0, 4095))

    @staticmethod
    def csi_bytes(fade):
        return np.clip(np.round(fade * CSI_ONE), 0, 255).astype(np.uint8).tobytes()


def float_llr(y, kind, snr_db, qm, fade):
    """Exact LLR of the channel, for the floating-point reference decoder."""
    llr = 2.0 * y / noise_variance(snr_db)
    if kind == "fading_csi":
        llr = llr * np.repeat(fade, qm)
    elif kind == "fading_nocsi":
        llr = llr * E_A
    return llr
