"""Rockford-DSP BER counting and theory"""
import numpy as np
from scipy.special import erfc
from scipy.optimize import brentq


def q_function(x):
    return 0.5 * erfc(np.asarray(x) / np.sqrt(2.0))


def theory_qpsk(esn0_db):
    esn0 = 10.0 ** (np.asarray(esn0_db) / 10.0)
    return q_function(np.sqrt(esn0))


def theory_16qam(esn0_db):
    """Gray-mapped square 16QAM, exact per-dimension 4-PAM bit error rate."""
    esn0 = 10.0 ** (np.asarray(esn0_db) / 10.0)
    inverse_sigma = np.sqrt(esn0 / 5.0)
    q1 = q_function(inverse_sigma)
    q3 = q_function(3 * inverse_sigma)
    q5 = q_function(5 * inverse_sigma)
    return (3 * q1 + 2 * q3 - q5) / 4.0


def theory(modulation, esn0_db):
    return theory_16qam(esn0_db) if modulation == "16qam" else theory_qpsk(esn0_db)


def required_esn0(modulation, ber):
    """Es/N0 in dB at which the theory reaches the given BER."""
    return brentq(lambda x: float(theory(modulation, x)) - ber, -10.0, 30.0)


def penalty_db(modulation, ber, esn0_db):
    """Penalty in dB of a measured BER at esn0_db against theory."""
    if not 0 < ber < float(theory(modulation, -10.0)):
        return float("nan")
    return esn0_db - required_esn0(modulation, ber)


def count_errors(sent, received):
    sent = np.asarray(sent)
    received = np.asarray(received)
    if sent.shape != received.shape:
        raise ValueError(f"shape mismatch {sent.shape} against {received.shape}")
    return int(np.count_nonzero(sent != received)), int(sent.size)


def ber(sent, received):
    errors, total = count_errors(sent, received)
    return errors / total if total else float("nan")
