# =============================================================================
# tp.py : transform-precoded jobs for the top-level tests
# =============================================================================

import math

from alm_model.scenario import Job
from alm_model.vectors import encode_tb, n_re_for_rate, transmit

MODULATION_NAMES = {0: "pi/2-BPSK", 1: "QPSK", 2: "16-QAM", 3: "64-QAM", 4: "256-QAM"}


def qm_of(mod):
    return 1 if mod == 0 else 2 * mod


def symbols_for_rate(tb, rate, mod, m_rb):
    """DFT-s-OFDM symbols that bring the code rate to rate or just below."""
    return max(1, math.ceil(n_re_for_rate(tb, rate, mod, 1) / (12 * m_rb)))


def tp_job(tbs, m_rb, mod=1, bg2=0, zc=None, rate=None, symbols=None, rv=0, snr_db=None,
           scale=None, channel=None, seed=0, ctx=0, iter_max=8, et_en=0, new_ctx=1, ndi=0,
           rnti=0x4321, n_id=123, scr_offset=0, tbs_lbrm=0, sb_fmt=0, sb_shift=0, tb=None,
           name=""):
    """One encoded TB on transform-precoded symbols of M_RB PRBs.

    N_RE is a whole number of symbols, given or taken from the code rate
    (1/3 by default). channel holds the model's channel keywords (selective,
    hold_gain, junk, response). tb reuses an encoded TB, for a retransmission.
    """
    tb = tb if tb is not None else encode_tb(tbs, bg2=bg2, zc=zc, seed=seed)
    if symbols is None:
        symbols = symbols_for_rate(tb, rate if rate is not None else 1 / 3, mod, m_rb)
    n_re = symbols * 12 * m_rb
    tx = transmit(tb, n_re, mod=mod, layers=1, rv=rv, rnti=rnti, n_id=n_id, snr_db=snr_db,
                  scale=scale, seed=seed + 1, iter_max=iter_max, et_en=et_en, new_ctx=new_ctx,
                  ndi=ndi, ctx=ctx, scr_offset=scr_offset, tbs_lbrm=tbs_lbrm, sb_fmt=sb_fmt,
                  sb_shift=sb_shift, channel=channel, tp_en=1, tp_mrb=m_rb)
    noiseless = snr_db is None and not (channel or {}).get("selective")
    label = name or (f"TP M_RB={m_rb} x{symbols} {MODULATION_NAMES[mod]} A={tb.tbs} "
                     f"BG{2 if tb.bg2 else 1} Zc={tb.zc} RV{rv}")
    job = Job(tx.desc, tx.beats, label, tb=tb, noiseless=noiseless)
    job.extra["tx"] = tx
    return job


def plain_job(tbs, mod=1, layers=1, bg2=0, zc=None, rate=None, n_re=None, rv=0, snr_db=None,
              seed=0, ctx=0, iter_max=8, et_en=0, new_ctx=1, ndi=0, rnti=0x4321, n_id=123,
              scr_offset=0, sb_fmt=0, sb_shift=0, tb=None, name=""):
    """One encoded TB without transform precoding, optionally on a given TB."""
    tb = tb if tb is not None else encode_tb(tbs, bg2=bg2, zc=zc, seed=seed)
    if n_re is None:
        n_re = n_re_for_rate(tb, rate if rate is not None else 1 / 3, mod, layers)
    tx = transmit(tb, n_re, mod=mod, layers=layers, rv=rv, rnti=rnti, n_id=n_id, snr_db=snr_db,
                  seed=seed + 1, iter_max=iter_max, et_en=et_en, new_ctx=new_ctx, ndi=ndi,
                  ctx=ctx, scr_offset=scr_offset, sb_fmt=sb_fmt, sb_shift=sb_shift)
    label = name or (f"plain {MODULATION_NAMES[mod]} NL={layers} A={tb.tbs} "
                     f"BG{2 if tb.bg2 else 1} Zc={tb.zc} RV{rv}")
    job = Job(tx.desc, tx.beats, label, tb=tb, noiseless=snr_db is None)
    job.extra["tx"] = tx
    return job
