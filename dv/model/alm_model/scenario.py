# =============================================================================
# scenario.py : transport-block jobs and memory layout for top tests
# =============================================================================

from dataclasses import dataclass, field

import numpy as np

from . import record, uci
from .frontend import Beat, beats_per_re
from .params import Descriptor, derive
from .top import JobResult
from .vectors import encode_tb, n_re_for_rate, transmit

# =============================================================================
# Memory layout
# =============================================================================

RING_BASE      = 0x0010_0000
RECORD_BASE    = 0x0020_0000
RECORD_STRIDE  = 0x400
PAYLOAD_BASE   = 0x0100_0000
PAYLOAD_STRIDE = 0x0004_0000
SOFTBUF_BASE   = 0x1000_0000
SOFTBUF_STRIDE = 0x0080_0000
UCI_BASE       = 0x30_0000_0000
UCI_STRIDE     = 0x0010_0000


@dataclass
class Layout:
    """Addresses of job n's record, payload, UCI buffer and soft buffers.

    Every job gets its own record, payload and UCI area, so a stray write of
    one job lands where no other job's result is checked. Soft buffers are
    placed by HARQ context. A skew moves each job's area by that many 32-byte
    beats more than the job before, modulo 4 KB.
    """
    ring_base: int = RING_BASE
    record_base: int = RECORD_BASE
    payload_base: int = PAYLOAD_BASE
    softbuf_base: int = SOFTBUF_BASE
    uci_base: int = UCI_BASE
    payload_skew: int = 0
    uci_skew: int = 0

    def record(self, job):
        return self.record_base + job * RECORD_STRIDE

    def payload(self, job):
        return self.payload_base + job * PAYLOAD_STRIDE + (self.payload_skew * 32 * job) % 4096

    def softbuf(self, ctx):
        return self.softbuf_base + ctx * SOFTBUF_STRIDE

    def uci(self, job):
        return self.uci_base + job * UCI_STRIDE + (self.uci_skew * 32 * job) % 4096


# =============================================================================
# Jobs
# =============================================================================


@dataclass
class Job:
    desc: Descriptor
    beats: list
    name: str = ""
    tb: object = None
    noiseless: bool = False
    result: object = None
    index: int = None
    number: int = None
    extra: dict = field(default_factory=dict)

    @property
    def tdata(self):
        return [beat.tdata() for beat in self.beats]

    @property
    def tuser(self):
        return [beat.tuser() for beat in self.beats]


def tp_fields(tp_mrb):
    """Descriptor fields of transform precoding at M_RB = tp_mrb, none for 0."""
    return {"tp_en": 1, "tp_mrb": tp_mrb} if tp_mrb else {}


def tb_job(tbs, bg2=0, zc=None, mod=1, layers=1, rv=0, rate=None, n_re=None, snr_db=None,
           scale=None, noise_layers=None, seed=0, ctx=0, iter_max=8, et_en=0, new_ctx=1,
           ndi=0, rnti=0x4321, n_id=123, scr_offset=0, tbs_lbrm=0, tp_mrb=0, channel=None,
           name=""):
    """One encoded TB as a job; n_re comes from rate when not given.

    A nonzero tp_mrb makes a transform-precoded job of M_RB = tp_mrb, whose
    N_RE from rate is rounded up to whole DFT-s-OFDM symbols; channel holds
    the keywords of vectors.tp_channel.
    """
    tb = encode_tb(tbs, bg2=bg2, zc=zc, seed=seed)
    if n_re is None:
        n_re = n_re_for_rate(tb, rate if rate is not None else 1 / 3, mod, layers)
        if tp_mrb:
            n_re = -(-n_re // (12 * tp_mrb)) * 12 * tp_mrb
    tx = transmit(tb, n_re, mod=mod, layers=layers, rv=rv, rnti=rnti, n_id=n_id, snr_db=snr_db,
                  scale=scale, seed=seed + 1, noise_layers=noise_layers, iter_max=iter_max,
                  et_en=et_en, new_ctx=new_ctx, ndi=ndi, ctx=ctx, scr_offset=scr_offset,
                  tbs_lbrm=tbs_lbrm, channel=channel, **tp_fields(tp_mrb))
    noiseless = snr_db is None and (noise_layers is None or all(v is None for v in noise_layers))
    job = Job(tx.desc, tx.beats, name or f"A={tbs} BG{2 if bg2 else 1} Zc={tb.zc} Qm={tx.desc.qm} "
              f"NL={layers} RV{rv}" + (f" TP M_RB={tp_mrb}" if tp_mrb else ""), tb=tb,
              noiseless=noiseless)
    job.extra["tx"] = tx
    return job


def uci_job(tbs, symbols, fh=0, ack_bits=0, csi1_bits=0, csi2_bits=0, q_ack=0, q_rvd=0,
            q_csi1=0, q_csi2=0, ack_mode=None, bg2=0, zc=None, mod=1, layers=1, rv=0,
            snr_db=None, scale=None, noise_layers=None, seed=0, ctx=0, iter_max=8, et_en=0,
            new_ctx=1, ndi=0, rnti=0x4321, n_id=123, scr_offset=0, tbs_lbrm=0, tp_mrb=0,
            channel=None, name=""):
    """One encoded TB with UCI multiplexed, on a symbol table of (REs, DMRS) pairs.

    N_RE is the table's sum. ACK_MODE follows from ack_bits unless given: none
    for 0, reserved REs for one or two bits, otherwise full. The transmission,
    with the coded UCI bits, is kept in extra["tx"].
    """
    if ack_mode is None:
        ack_mode = 0 if not ack_bits else 1 if ack_bits <= 2 else 2
    tb = encode_tb(tbs, bg2=bg2, zc=zc, seed=seed)
    n_re = sum(res for res, _ in symbols)
    bits = {uci.ACK: ack_bits, uci.CSI1: csi1_bits, uci.CSI2: csi2_bits}
    tx = transmit(tb, n_re, mod=mod, layers=layers, rv=rv, rnti=rnti, n_id=n_id, snr_db=snr_db,
                  scale=scale, seed=seed + 1, noise_layers=noise_layers, iter_max=iter_max,
                  et_en=et_en, new_ctx=new_ctx, ndi=ndi, ctx=ctx, scr_offset=scr_offset,
                  tbs_lbrm=tbs_lbrm, uci_bits=bits, uci_en=1, fh=fh, n_symb=len(symbols),
                  symbols=list(symbols), ack_mode=ack_mode, q_ack=q_ack, q_rvd=q_rvd,
                  q_csi1=q_csi1, q_csi2=q_csi2, channel=channel, **tp_fields(tp_mrb))
    noiseless = snr_db is None and (noise_layers is None or all(v is None for v in noise_layers))
    job = Job(tx.desc, tx.beats, name or f"A={tbs} UCI {ack_bits}/{csi1_bits}/{csi2_bits} bits "
              f"Q'={q_ack}/{q_rvd}/{q_csi1}/{q_csi2} FH{fh} Qm={tx.desc.qm} NL={layers}",
              tb=tb, noiseless=noiseless)
    job.extra["tx"] = tx
    return job


def raw_job(desc, beats=None, name=""):
    """A job from a bare descriptor, for example one that must be rejected.

    Without beats the packet carries N_RE random REs (at least one).
    """
    if beats is None:
        rng = np.random.default_rng(desc.n_re * 7 + desc.tbs)
        count = max(1, desc.n_re) * beats_per_re(desc.layers)
        samples = rng.integers(-12000, 12000, (count, 4))
        beats = [Beat(*map(int, s), 40, 40) for s in samples]
    return Job(desc, beats, name or "raw")


def resize_packet(job, count, seed=0):
    """Cut the packet to count beats, or pad it with random beats.

    A beat is an RE with one or two layers and half an RE with three or four.
    """
    beats = list(job.beats[:count])
    rng = np.random.default_rng(seed)
    while len(beats) < count:
        i0, q0, i1, q1 = (int(v) for v in rng.integers(-9000, 9000, 4))
        beats.append(Beat(i0, q0, i1, q1, int(rng.integers(1, 255)), int(rng.integers(1, 255))))
    job.beats = beats
    job.noiseless = False
    return job


def params_of(job, p):
    return derive(job.desc, p=p)


# =============================================================================
# Prediction
# =============================================================================


def extra_rejections(params):
    """Rejection rules of the interface specification that derive() lacks.

    K' < 2 Zc puts fillers in the punctured columns and is rejected.
    """
    if params.param_err:
        return ()
    if params.k_prime < 2 * params.zc:
        return ("K_PRIME_LT_2ZC",)
    return ()


def predict(model, desc, beats, desc_index, **faults):
    """The model's result for one job, with the rejections above applied first.

    A job rejected here never reaches the model, so its HARQ context is left
    alone, as for any rejected job. Faults are passed on to run_job.
    """
    params = derive(desc, desc_index, model.llr_clip, model.ms_offset, model.p)
    extra = extra_rejections(params)
    if not extra:
        return model.run_job(desc, beats, desc_index=desc_index, **faults)
    params.param_err = 1
    params.errors = params.errors + extra
    result = JobResult(params, status=record.PARAM_ERR)
    result.record = record.Record(record.PARAM_ERR, desc_index, desc.tbs, desc.user_tag, [])
    return result
