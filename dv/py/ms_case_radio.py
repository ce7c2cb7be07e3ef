# ============================================================================
# ms_case_radio.py : channels, NR symbols, noise and sample quantization
# ============================================================================

import numpy as np

# ----------------------------------------------------------------------------
# Modulations
# ----------------------------------------------------------------------------
BITS_PER_SYMBOL = {0: 2, 1: 4, 2: 6, 3: 8}
PAM_SIZE = {0: 2, 1: 4, 2: 8, 3: 16}
ENERGY = {0: 2.0, 1: 10.0, 2: 42.0, 3: 170.0}

SAMPLE_MAX = 32767
SIGMA_FRAC = 4
SIGMA_MAX = 0xFFFF
INV_MANT_BASE = 2048
INV_EXP_OFFSET = 8


def pam_axis(bits):
    """Odd-integer amplitude of one axis from its NR bits, first bit first."""
    count = bits.shape[-1]
    level = np.ones(bits.shape[:-1], dtype=np.int64)
    for k in range(count - 1, 0, -1):
        level = (1 << (count - k)) - (1 - 2 * bits[..., k].astype(np.int64)) * level
    return (1 - 2 * bits[..., 0].astype(np.int64)) * level


def nr_modulate(bits, mod):
    """TS 38.211 section 5.1 mapping of bit groups to lattice points.

    Returns the odd-integer lattice point (re, im); dividing by
    sqrt(ENERGY[mod]) gives the unit-energy symbol.
    """
    even = bits[..., 0::2]
    odd = bits[..., 1::2]
    return pam_axis(even), pam_axis(odd)


# ----------------------------------------------------------------------------
# Channels
# ----------------------------------------------------------------------------
def correlation_root(size, rho):
    index = np.arange(size)
    corr = rho ** np.abs(index[:, None] - index[None, :])
    return np.linalg.cholesky(corr)


def channel(rng, count, ports, layers, kind, rho_rx=0.0, rho_tx=0.0):
    """count channels of ports by layers, unit average power per entry."""
    shape = (count, ports, layers)
    white = (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) / np.sqrt(2.0)
    if kind == "iid":
        return white
    if kind == "exp":
        left = correlation_root(ports, rho_rx)
        right = correlation_root(layers, rho_tx)
        return left[None, :, :] @ white @ right.T.conj()[None, :, :]
    raise ValueError("unknown channel kind %r" % kind)


# ----------------------------------------------------------------------------
# Quantization
# ----------------------------------------------------------------------------
def quantize(values, gain):
    """Complex values to saturated 16-bit I and Q integers."""
    re = np.clip(np.rint(values.real * gain), -SAMPLE_MAX - 1, SAMPLE_MAX).astype(np.int64)
    im = np.clip(np.rint(values.imag * gain), -SAMPLE_MAX - 1, SAMPLE_MAX).astype(np.int64)
    return re, im


def sample_words(re, im):
    return ((im.astype(np.int64) & 0xFFFF) << 16) | (re.astype(np.int64) & 0xFFFF)


def noise_word(sigma):
    """Noise word of interface section 6.1 for sigma in sample units."""
    sigma_field = int(min(SIGMA_MAX, max(1, round(sigma * (1 << SIGMA_FRAC)))))
    sigma_q = sigma_field / float(1 << SIGMA_FRAC)
    inverse = 1.0 / (sigma_q * sigma_q)

    # Mantissa 2048 + mf in [2048, 4095], value (2048 + mf) 2^-(ef + 8)
    exponent = 3 - int(np.floor(np.log2(inverse)))
    mantissa = int(round(inverse * 2.0 ** (exponent + INV_EXP_OFFSET)))
    if mantissa >= 2 * INV_MANT_BASE:
        mantissa //= 2
        exponent -= 1
    if exponent < 0:
        exponent, mantissa = 0, 2 * INV_MANT_BASE - 1
    if exponent > 31:
        exponent, mantissa = 31, INV_MANT_BASE
    return (exponent << 27) | ((mantissa - INV_MANT_BASE) << 16) | sigma_field
