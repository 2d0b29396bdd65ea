"""Rockford-DSP transaction-level model"""

from . import cdc, cdiv, chain, cpr, ctl, demap, fft, fixed, frame, ingest, mimo, sync, tr, upd

__all__ = ["cdc", "cdiv", "chain", "cpr", "ctl", "demap", "fft", "fixed", "frame", "ingest",
           "mimo", "sync", "tr", "upd"]
