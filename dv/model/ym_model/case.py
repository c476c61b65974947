# Test-case generation from a case definition

import math
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

from . import budget, part, regs, soft, tables
from .derive import code_block_geometry, derive
from .descriptor import DESC_BYTES, Descriptor
from .enc_case import EncodeCase
from .harq import HEADER_BYTES, UPDATING, BusCounter, Header, buffer_bytes, column_addr, column_beats, runs_of
from .memory import ByteMemory, beat_hex
from .system import CMPL_BYTES, END_TIME_BYTE, STOP_BYTE, Subsystem
from .transmit import encode_tb, rate_match_tb

PAGE = 4096
DESC_BASE = 0x0001_0000
OUT_BASE = 0x0100_0000
HARQ_BASE = 0x0040_0000
BEAT_LLRS = 64

CONFIG_DEFAULTS = {
    "serial": 0,
    "seed": 1,
    "host_lat": [4, 32],
    "harq_lat": [4, 32],
    "backpressure": 10,
    "stream_gap": 10,
    "irq_enable": 0xF,
    "z_max": tables.ZC_LIMIT,
    "compand_build": 1,
    "harq_init": "zero",
    "time_base": 0,
    "budget_reserve": 0,
    "budget_rules": "auto",
}

# Settings fixed by the build of the design under test
BUILD_CONFIG = {
    "default": {"compand_build": 1, "dec_cores": 2, "dual_issue": 1},
    "allout": {"compand_build": 0, "dec_cores": 1, "dual_issue": 0},
}

JOB_DEFAULTS = {
    "bg": 1,
    "qm": 2,
    "nl": 1,
    "rv": 0,
    "ndi": 0,
    "harq_en": 0,
    "harq_flush": 0,
    "compand": 0,
    "early_term": 1,
    "offset_ms": 0,
    "ms_offset": 1,
    "pre_iter": 0,
    "max_iter": 8,
    "llr_scale": 32,
    "lbrm": 0,
    "tbs_lbrm": 0,
    "amp": 40,
    "llr_unit": 4.0,
    "fault_beats": 2,
    "out_offset": 0,
    "budget_en": 0,
    "slot": 0,
    "deadline": 0,
    "slot_blocks_after": 0,
    "soft_en": 0,
    "soft_mode": 0,
    "soft_offset": 0,
}

JOB_KEYS = set(JOB_DEFAULTS) | {
    "A", "G", "E", "harq", "snr_db", "error_free", "seed", "tag", "cookie", "fault",
    "raw", "raw_add", "new_data", "packet_beats", "name",
    "preload", "after_reset", "complete", "inject", "desc_read_err", "block_snr_db",
    "min_iter", "expect_late", "sweep", "raw_bytes", "soft_addr", "loopback", "missing_packet",
    "harq_cell", "harq_offset",
}

# Fields of a loopback decode job taken from its encode job
LOOPBACK_FIELDS = {"bg": "bg", "A": "A", "qm": "qm", "nl": "nl", "rv": "rv", "lbrm": "lbrm", "tbs_lbrm": "tbs_lbrm"}

# Error responses the model places on bursts of one job, by the memory model's counter
INJECT_KINDS = ("harq_bresp_err", "harq_rresp_err", "host_bresp_err", "soft_bresp_err")


def _align(value, step=PAGE):
    return -(-value // step) * step


@dataclass
class Packet:
    tag: int
    llrs: np.ndarray            # every lane of every beat


@dataclass
class PreparedJob:
    index: int
    spec: dict
    desc: Descriptor
    params: object
    packets: list = field(default_factory=list)
    wrong_tags: int = 0
    info_bits: np.ndarray = None
    phase: str = "main"             # preload, main or after (the soft reset)
    ring: int = 0                   # ring entry within its phase
    check: str = None               # outcome of the HARQ window check, None when not checked
    harq_offset: int = 0            # harq_addr as the descriptor carries it

    @property
    def beats(self):
        return sum(len(pk.llrs) for pk in self.packets) // BEAT_LLRS


def _rng(seed, *salt):
    return np.random.default_rng([int(seed)] + [int(s) for s in salt])


def _job_spec(raw, defaults, index):
    spec = dict(JOB_DEFAULTS)
    spec.update(defaults or {})
    spec.update(raw)
    unknown = set(spec) - JOB_KEYS
    if unknown:
        raise ValueError(f"job {index}: unknown keys {sorted(unknown)}")
    if "A" not in spec and "loopback" not in spec:
        raise ValueError(f"job {index}: A is required")
    return spec


def _nominal_desc(spec, index, case_seed):
    desc = Descriptor(
        tag=spec.get("tag", 0x100 + index),
        bg2=int(spec["bg"] == 2), ndi=spec["ndi"], harq_flush=spec["harq_flush"],
        harq_en=spec["harq_en"], compand=spec["compand"], early_term=spec["early_term"],
        offset_ms=spec["offset_ms"], lbrm=spec["lbrm"], qm=spec["qm"], nl=spec["nl"],
        rv=spec["rv"], pre_iter=spec["pre_iter"], max_iter=spec["max_iter"],
        ms_offset=spec["ms_offset"], llr_scale=spec["llr_scale"], tbs=spec["A"],
        tbs_lbrm=spec["tbs_lbrm"],
        cookie=spec.get("cookie", (case_seed << 32) | (0xC0DE0000 + index)),
        budget_en=int(spec["budget_en"]), slot=int(spec["slot"]),
        min_iter=int(spec.get("min_iter", 1 if spec["budget_en"] else 0)),
        soft_en=int(spec["soft_en"]), soft_mode=int(spec["soft_mode"]),
        harq_cell=int(spec.get("harq_cell", 0)),
    )
    if isinstance(spec["slot_blocks_after"], int):
        desc.slot_blocks_after = spec["slot_blocks_after"]
    if "G" in spec:
        desc.g = spec["G"]
    else:
        target = spec.get("E")
        if target is None:
            raise ValueError(f"job {index}: G or E is required")
        geo = derive(desc.copy(g=spec["qm"] * spec["nl"]))
        desc.g = target * max(geo.C, 1)
    return desc


def _llrs_from_bits(tx_bits, spec, rng):
    """Quantized LLRs: positive favours bit 0."""
    symbols = 1.0 - 2.0 * tx_bits.astype(np.float64)
    if spec.get("snr_db") is None or spec.get("error_free"):
        return (symbols * spec["amp"]).astype(np.int64)
    snr = 10.0 ** (spec["snr_db"] / 10.0)
    sigma = math.sqrt(1.0 / (2.0 * snr))
    received = symbols + rng.normal(0.0, sigma, len(symbols))
    llr = 2.0 * received / sigma**2
    return np.clip(np.round(llr * spec["llr_unit"]), -128, 127).astype(np.int64)


def _block_llrs(tx_bits, spec, p, rng, index):
    """LLRs of the transport block, with the noise of each block from block_snr_db when given."""
    levels = spec.get("block_snr_db")
    if levels is None:
        return _llrs_from_bits(tx_bits, spec, rng)
    if len(levels) != p.C:
        raise ValueError(f"job {index}: block_snr_db lists {len(levels)} blocks, C is {p.C}")

    # A null entry gives the block noiseless LLRs
    parts = []
    start = 0
    for r, snr in enumerate(levels):
        block = dict(spec, snr_db=snr, error_free=int(snr is None))
        parts.append(_llrs_from_bits(tx_bits[start:start + p.E(r)], block, rng))
        start += p.E(r)
    return np.concatenate(parts)


def _packet_lanes(llrs, beats, rng):
    """Pad or cut the LLRs to whole beats; unused lanes carry random values."""
    lanes = rng.integers(-128, 128, beats * BEAT_LLRS)
    count = min(len(llrs), len(lanes))
    lanes[:count] = llrs[:count]
    return lanes


def random_jobs(settings):
    """Legal single-block jobs drawn from a seeded generator."""
    rng = _rng(settings.get("seed", 1), 3)
    zc_max = settings.get("zc_max", 64)
    snr = settings.get("snr_db", [2.0, 5.0])
    buffers = settings.get("harq_buffers", 0)
    state = {}
    jobs = []
    while len(jobs) < settings.get("count", 4):
        bg = int(rng.integers(1, 3))
        A = 8 * int(rng.integers(3, 200))
        geo = code_block_geometry(bg, A)
        if geo["C"] != 1 or geo["zc"] > zc_max:
            continue
        qm = int(rng.choice([1, 2, 4, 6, 8]))
        nl = int(rng.integers(1, 3))
        rate = float(rng.uniform(0.3, 0.85))
        step = qm * nl
        E = max(step, int(round(geo["Kp"] / rate / step)) * step)
        job = {
            "bg": bg, "A": A, "G": E, "qm": qm, "nl": nl,
            "snr_db": round(float(rng.uniform(*snr)), 2),
            "early_term": int(rng.random() < 0.8),
            "offset_ms": int(rng.integers(0, 2)),
            "ms_offset": int(rng.integers(0, 4)),
            "pre_iter": int(rng.integers(0, 3)),
            "max_iter": int(rng.integers(2, 9)),
            "llr_scale": int(rng.integers(20, 48)),
            "rv": 0,
        }
        if buffers:
            buf = int(rng.integers(0, buffers))
            last = state.get(buf)
            job.update(harq_en=1, harq=buf, compand=int(rng.random() < 0.3))
            if last and last["bg"] == bg and rng.random() < 0.6:
                job.update(A=last["A"], bg=last["bg"], ndi=last["ndi"], compand=last["compand"],
                           rv=int(rng.choice([2, 3, 1])))
                job["G"] = max(step, int(round(code_block_geometry(bg, job["A"])["Kp"] / rate / step)) * step)
            else:
                job["ndi"] = 1 - last["ndi"] if last else 0
            state[buf] = job
        jobs.append(job)
    return jobs


class CaseBuilder:
    def __init__(self, case, name, build="default"):
        self.name = name
        self.config = dict(CONFIG_DEFAULTS)
        self.config.update(case.get("config") or {})
        self.config.update(BUILD_CONFIG[build])
        self.case = case
        self.seed = int(self.config["seed"])
        defaults = case.get("defaults") or {}
        listed = list(case.get("jobs") or [])
        if case.get("random_jobs"):
            listed += random_jobs(case["random_jobs"])
        self.specs = [_job_spec(job, defaults, k) for k, job in enumerate(listed)]
        self.jobs = []
        self.log = []
        self.enc = EncodeCase(case, self.config, self.seed, name) if case.get("enc_jobs") else None
        self.stalled = None
        self.part = part.Partition()
        self.part_lines = []
        self.part_used = bool(self.config.get("windows") or case.get("ops")
                              or any("harq_cell" in s or "harq_offset" in s for s in self.specs))

    # Addresses
    def _layout(self, descs):
        num = len(descs)
        self.desc_size = int(self.config.get("desc_size", 0)) or num + 1
        self.cmpl_size = int(self.config.get("cmpl_size", 0)) or num + 1
        self.desc_base = int(self.config.get("desc_base", DESC_BASE))
        desc_end = self.desc_base + DESC_BYTES * self.desc_size
        self.cmpl_base = int(self.config.get("cmpl_base", _align(desc_end) + PAGE))
        cmpl_end = self.cmpl_base + CMPL_BYTES * self.cmpl_size
        if self.desc_base % DESC_BYTES or self.cmpl_base % CMPL_BYTES:
            raise ValueError(f"{self.name}: ring bases must be aligned to their entry sizes")
        if self.cmpl_base < desc_end and self.desc_base < cmpl_end:
            raise ValueError(f"{self.name}: the descriptor and completion rings overlap")
        out = max(OUT_BASE, _align(desc_end) + PAGE, _align(cmpl_end) + PAGE)
        for spec, desc in zip(self.specs, descs):
            desc.out_addr = out + int(spec["out_offset"])
            out = _align(desc.out_addr + -(-desc.tbs // 8) + 64) + PAGE

        # Soft-output regions follow, each on pages of its own
        for spec, desc in zip(self.specs, descs):
            if "soft_addr" in spec:
                desc.soft_addr = int(spec["soft_addr"])
            elif desc.soft_en:
                desc.soft_addr = out + int(spec["soft_offset"])
                out = _align(desc.soft_addr + desc.g + 64) + PAGE
        self.harq_addr = {}
        sizes = {}
        for spec, desc in zip(self.specs, descs):
            if not desc.harq_en:
                continue
            p = derive(desc)
            bg, zc, C = p.bg, p.zc or 2, max(p.C, 1)
            sizes[spec["harq"]] = max(sizes.get(spec["harq"], 0), buffer_bytes(bg, zc, C, desc.compand))
        offset = int(self.config.get("harq_base_offset", 0))
        if offset % 64 or not 0 <= offset < PAGE:
            raise ValueError("harq_base_offset must be a multiple of 64 below 4096")
        addr = HARQ_BASE
        for buf in sorted(sizes):
            self.harq_addr[buf] = addr + offset
            addr = _align(addr + offset + sizes[buf]) + PAGE
        for spec, desc in zip(self.specs, descs):
            if desc.harq_en:
                desc.harq_addr = self.harq_addr[spec["harq"]]
                if "harq_offset" in spec:
                    desc.harq_addr = int(spec["harq_offset"])
                    self.harq_addr[spec["harq"]] = desc.harq_addr

    def _link_loopback(self):
        """A loopback decode job takes the parameters of its encode job."""
        for k, spec in enumerate(self.specs):
            source = spec.get("loopback")
            if source is None:
                continue
            if self.enc is None or not 0 <= int(source) < len(self.enc.specs):
                raise ValueError(f"job {k}: loopback names no encode job")
            if k != int(source):
                raise ValueError(f"job {k}: a loopback decode job must sit at the index of its encode job")
            enc_spec = self.enc.specs[int(source)]
            for ours, theirs in LOOPBACK_FIELDS.items():
                spec[ours] = enc_spec[theirs]
            spec.pop("E", None)
            spec["G"] = self.enc._nominal(int(source), enc_spec).g

    def _decode_end(self, descs):
        """First address above every decode ring and output region."""
        ends = [self.desc_base + DESC_BYTES * self.desc_size, self.cmpl_base + CMPL_BYTES * self.cmpl_size]
        for desc in descs:
            ends.append(desc.out_addr + -(-desc.tbs // 8) + 64)
            if desc.soft_en:
                ends.append(desc.soft_addr + desc.g + 64)
        return max(ends)

    # Job preparation
    def prepare(self):
        if self.enc:
            self._link_loopback()
        descs = []
        for k, spec in enumerate(self.specs):
            if spec["harq_en"] and "harq" not in spec:
                raise ValueError(f"job {k}: harq_en needs a harq buffer id")
            descs.append(_nominal_desc(spec, k, self.seed))
        self._layout(descs)
        if self.enc:
            self.enc.prepare(self.config["z_max"], self._decode_end(descs))

        processes = {}
        for k, (spec, desc) in enumerate(zip(self.specs, descs)):
            for key, value in (spec.get("raw") or {}).items():
                if not hasattr(desc, key):
                    raise ValueError(f"job {k}: raw field {key} is not a descriptor field")
                setattr(desc, key, value)
            for key, value in (spec.get("raw_add") or {}).items():
                setattr(desc, key, getattr(desc, key) + value)
            raw_bytes = self._raw_bytes(k, spec)
            if raw_bytes:
                packed = bytearray(desc.pack())
                for offset, value in raw_bytes.items():
                    packed[offset] = value
                decoded = Descriptor.unpack(bytes(packed))
                for key in vars(decoded):
                    setattr(desc, key, getattr(decoded, key))
            p = derive(desc, self.config["z_max"], bool(self.config["compand_build"]))
            job = PreparedJob(k, spec, desc, p)
            rng = _rng(spec.get("seed", self.seed * 1000 + k), 7)

            # Packet with a foreign tag ahead of the job's own
            if spec.get("fault") == "wrong_tag":
                foreign = (desc.tag ^ 0x8000) & 0xFFFF
                beats = int(spec["fault_beats"]) + 1
                job.packets.append(Packet(foreign, rng.integers(-128, 128, beats * BEAT_LLRS)))
                job.wrong_tags = 1

            if not p.legal:
                beats = int(spec.get("packet_beats", 2))
                job.packets.append(Packet(desc.tag, rng.integers(-128, 128, beats * BEAT_LLRS)))
                self.jobs.append(job)
                continue

            # Send an encode job's bits as saturated LLRs
            if spec.get("loopback") is not None:
                source = int(spec["loopback"])
                job.info_bits = np.unpackbits(self.enc.jobs[source].payload)
                llrs = self.enc.llrs(source)
                job.packets.append(Packet(desc.tag, _packet_lanes(llrs, -(-p.G // BEAT_LLRS), rng)))
                self.jobs.append(job)
                continue

            # Information bits, shared by the transmissions of one process
            pid = spec.get("harq", ("job", k))
            prev = processes.get(pid)
            new_data = spec.get("new_data")
            if new_data is None:
                new_data = prev is None or prev[0] != desc.ndi or prev[1] != (desc.bg2, desc.tbs)
            if new_data:
                bits = _rng(spec.get("seed", self.seed * 1000 + k), 1).integers(0, 2, desc.tbs)
            else:
                bits = prev[2]
            job.info_bits = bits

            # Encoding, reused for a retransmission, then rate matching and channel
            if not new_data and prev[3][0] == p.bg:
                coded = prev[3][1]
            else:
                _, coded = encode_tb(bits, p.bg)
            processes[pid] = (desc.ndi, (desc.bg2, desc.tbs), bits, (p.bg, coded))
            tx = rate_match_tb(coded, p, desc)
            llrs = _block_llrs(tx, spec, p, rng, k)
            beats = -(-p.G // BEAT_LLRS)
            if spec.get("fault") == "short":
                beats = max(1, beats - int(spec["fault_beats"]))
            elif spec.get("fault") == "long":
                beats += int(spec["fault_beats"])
            job.packets.append(Packet(desc.tag, _packet_lanes(llrs, beats, rng)))
            self.jobs.append(job)

    # Phases: preloaded transmissions, the jobs submitted first, the jobs after a soft reset
    def _phases(self):
        self.soft_reset = dict(self.config.get("soft_reset") or {})
        seen_main = seen_after = False
        counts = {"main": 0, "after": 0}
        for job in self.jobs:
            spec = job.spec
            if spec.get("preload"):
                if seen_main or seen_after:
                    raise ValueError(f"job {job.index}: preloaded jobs come first")
                if not (job.desc.harq_en and job.params.legal):
                    raise ValueError(f"job {job.index}: a preloaded job needs HARQ and a legal descriptor")
                job.phase = "preload"
                continue
            if spec.get("after_reset"):
                if not self.soft_reset:
                    raise ValueError(f"job {job.index}: after_reset without a soft_reset config")
                job.phase = "after"
                seen_after = True
            else:
                if seen_after:
                    raise ValueError(f"job {job.index}: jobs before the soft reset come first")
                job.phase = "main"
                seen_main = True
            job.ring = counts[job.phase]
            counts[job.phase] += 1
        self.main = [j for j in self.jobs if j.phase == "main"]
        self._by_index = {j.index: j for j in self.jobs}
        self.after = [j for j in self.jobs if j.phase == "after"]
        if self.soft_reset:
            if int(self.config["serial"]):
                raise ValueError("a soft-reset case runs with serial 0")
            if not self.main or not self.after:
                raise ValueError("a soft-reset case needs jobs before and after the reset")
            modes = [key for key in ("at_beat", "at_harq_write", "at_host") if key in self.soft_reset]
            if len(modes) != 1:
                raise ValueError("soft_reset needs exactly one of at_beat, at_harq_write and at_host")
        self.refill = len(self.main) >= self.desc_size
        if self.refill and self.soft_reset:
            raise ValueError("a soft-reset case needs a descriptor ring larger than its jobs")
        if self.after and len(self.after) >= self.desc_size:
            raise ValueError("the jobs after the soft reset must fit the descriptor ring")
        for job in self.jobs:
            if job.spec.get("missing_packet") and (self.soft_reset or job.spec.get("desc_read_err")):
                raise ValueError(f"job {job.index}: a missing packet takes no soft reset or ring halt")
            if (job.spec.get("inject") or job.spec.get("desc_read_err")) and job.phase != "main":
                raise ValueError(f"job {job.index}: errors are injected only before any soft reset")
            for kind in job.spec.get("inject") or {}:
                if kind not in INJECT_KINDS:
                    raise ValueError(f"job {job.index}: unknown inject kind {kind}")
                if self.soft_reset or not (int(self.config["serial"]) or self.case.get("ops")):
                    raise ValueError(f"job {job.index}: {kind} needs serial 1, because only then "
                                     "the burst order across jobs is fixed")

    # Model run
    def run(self):
        harq = ByteMemory()
        self.harq_init = ByteMemory()
        self._setup_windows()
        if self.config["harq_init"] == "random":
            rng = _rng(self.seed, 11)
            for buf in self.harq_addr:
                addr = self._buffer_abs(buf)
                users = [j for j in self.jobs
                         if j.spec.get("harq") == buf and j.params.legal and j.desc.harq_en]
                size = max((buffer_bytes(j.params.bg, j.params.zc, j.params.C, j.desc.compand)
                            for j in users), default=64)
                noise = rng.integers(0, 256, _align(size, 64), dtype=np.uint8)
                self.harq_init.write(addr, noise)
                harq.write(addr, noise)
        model = Subsystem(self.config["z_max"], bool(self.config["compand_build"]), harq)
        self.host = ByteMemory()
        self.harq_snapshots = []
        self.outcomes = {}
        self.injects = []
        self.expect_completions = None
        self.unsent_beats = 0
        self.ring_halted = False
        self.completions_before_reset = None
        self.harq_after_reset = None
        self.soft_reset_lines = []
        self.uncertain = set()
        self.unfetched = set()

        # Earlier transmissions held in the HARQ memory at the start
        self._phases()
        for job in (j for j in self.jobs if j.phase == "preload"):
            self._check(job, count=False)
            if not part.passed(job.check):
                raise ValueError(f"job {job.index}: a preloaded job must pass its window check")
            outcome = model.run(job.desc, job.packets[-1].llrs)
            self._log_job(job, outcome, "preloaded")
        self._patch_harq(harq)
        self.harq_init = harq.copy()
        model.harq_bus = BusCounter("harq")
        model.host_bus = BusCounter("host")
        model.soft_bus = BusCounter("soft")

        if self.soft_reset:
            self._run_soft_reset(model)
        elif self.case.get("ops"):
            self._run_ops(model)
        else:
            self._run_main(model)
        if self.enc:
            self.enc.run(self.host, self.log)
        self.harq = harq
        self.harq_bus_trace = model.harq_bus.trace
        self._resolve_budget()
        self.max_cycles = self._max_cycles()
        self._budget_expectations()

    def _patch_harq(self, harq):
        """Set bits in bytes of the initial HARQ image, after the preloaded jobs."""
        for entry in self.config.get("harq_patch") or []:
            buf = entry["harq"]
            if buf not in self.harq_addr:
                raise ValueError(f"harq_patch: no job uses HARQ buffer {buf}")
            addr = self._buffer_abs(buf) + int(entry.get("byte", 0))
            value = int(harq.read(addr, 1)[0]) | int(entry["set"])
            harq.write(addr, np.array([value & 0xFF], dtype=np.uint8))
            self.log.append(f"HARQ buffer {buf} byte {int(entry.get('byte', 0))} set to {value:#04x} "
                            "before the first job")

    def _cmpl_addr(self, job):
        return self.cmpl_base + CMPL_BYTES * (job.ring % self.cmpl_size)

    def _job_bursts(self, model, job):
        """HARQ reads, HARQ writes and host writes of a job, from a run on copies."""
        trial = Subsystem(model.z_max, model.compand_build, model.harq.copy())
        trial.run(job.desc, job.packets[-1].llrs, self._cmpl_addr(job))
        return {"harq_rresp_err": trial.harq_bus.reads, "harq_bresp_err": trial.harq_bus.writes,
                "host_bresp_err": trial.host_bus.writes, "soft_bresp_err": trial.soft_bus.writes}

    @staticmethod
    def _bus(model, kind):
        if kind.startswith("host"):
            return model.host_bus
        if kind.startswith("soft"):
            return model.soft_bus
        return model.harq_bus

    def _place_injects(self, model, job):
        """Turn the job's own burst numbers (from 1, or from -1 for the last) into the memory models'."""
        counts = None
        for kind, numbers in (job.spec.get("inject") or {}).items():
            numbers = numbers if isinstance(numbers, list) else [numbers]
            bus = self._bus(model, kind)
            for n in numbers:
                if int(n) < 0:
                    counts = counts or self._job_bursts(model, job)
                    n = counts[kind] + 1 + int(n)
                if int(n) < 1:
                    raise ValueError(f"job {job.index}: no burst {n} of {kind}")
                if kind.endswith("rresp_err"):
                    index = bus.reads + int(n)
                    bus.read_errors.add(index)
                else:
                    index = bus.writes + int(n)
                    bus.write_errors.add(index)
                self.injects.append((kind, index, job.index, int(n)))

    def _complete(self, model, job, label="", release=True):
        self._check(job)
        self._place_injects(model, job)
        reads, writes = model.harq_bus.reads, model.harq_bus.writes
        host_writes = model.host_bus.writes
        soft_writes = model.soft_bus.writes
        outcome = model.run(job.desc, job.packets[-1].llrs, self._cmpl_addr(job),
                            access_err=self._access_err(job))
        if release:
            self._release(job)
        for kind, index, owner, n in self.injects:
            if owner != job.index:
                continue
            bus = self._bus(model, kind)
            limit = {"harq_rresp_err": model.harq_bus.reads - reads,
                     "harq_bresp_err": model.harq_bus.writes - writes,
                     "host_bresp_err": model.host_bus.writes - host_writes,
                     "soft_bresp_err": model.soft_bus.writes - soft_writes}[kind]
            if n > limit:
                raise ValueError(f"job {job.index}: {kind} on burst {n} of {limit}")
            what = [t for t in bus.trace if t[1] == index and t[0] == ("read" if "rresp" in kind else "write")]
            self.log.append(f"job {job.index}: {kind} on its burst {n}, burst {index} of the "
                            f"{bus.name} port ({what[0][4]} at {what[0][2]:#x}, {what[0][3]} beats)")
        self.outcomes[job.index] = outcome
        if job.spec.get("loopback") is not None:
            self._check_loopback(job, outcome)
        if not outcome.desc_err and not outcome.access_err:
            self._expect_output(job.desc, outcome)
            if outcome.soft_export:
                self._check_soft_order(job, outcome)
                self._expect_soft(job.desc, outcome)
        cmpl = self._cmpl_addr(job)
        if outcome.cmpl_write_err:
            self.host.undefine(cmpl, CMPL_BYTES)
        else:
            self.host.write(cmpl, outcome.completion)

            # The testbench checks what depends on timing or on the counts the design reports
            if outcome.blocks:
                self.host.undefine(cmpl + END_TIME_BYTE, 4)
            if self._budgeted(job):
                if any(kind in ("host_bresp_err", "soft_bresp_err")
                       for kind, _, owner, _ in self.injects if owner == job.index):
                    raise ValueError(f"job {job.index}: a budget job takes no output or soft write error")
                C = job.params.C
                self.host.undefine(cmpl + 2, 1)
                self.host.undefine(cmpl + 4, 2)
                self.host.undefine(cmpl + 64, C)
                self.host.undefine(cmpl + STOP_BYTE, -(-C // 8))
                self.host.undefine(job.desc.out_addr, job.desc.tbs // 8)
                if outcome.soft_export:
                    self.host.undefine(job.desc.soft_addr, _align(job.params.G, 64))
        self._log_job(job, outcome, label)
        return outcome

    def _check_loopback(self, job, outcome):
        """Error-free bits of the encoder decode to its payload in one iteration."""
        payload = self.enc.jobs[int(job.spec["loopback"])].payload
        if outcome.desc_err or outcome.out_bytes != payload.tobytes():
            raise AssertionError(f"job {job.index}: the loopback does not decode to the encode payload")
        if any(b.iters != 1 or not b.crc_ok for b in outcome.blocks):
            raise AssertionError(f"job {job.index}: the loopback takes more than one iteration")
        self.log.append(f"job {job.index}: loopback of encode job {job.spec['loopback']} decodes to its "
                        "payload in one iteration")

    def _run_main(self, model):
        halted = False
        for job in self.main:
            if job.spec.get("missing_packet"):
                # Its packet is never sent, so the decode ring stalls on it
                if job is not self.main[-1] or int(self.config["serial"]):
                    raise ValueError(f"job {job.index}: a missing packet needs the last job and serial 0")
                self.stalled = job
                self._check(job)
                self.expect_completions = len(self.outcomes)
                self.log.append(f"job {job.index} tag {job.desc.tag:#06x}: packet never sent, no completion")
                continue
            if job.spec.get("desc_read_err") or halted:
                if not halted:
                    self.injects.append(("desc_rresp_err", job.ring + 1, job.index, 1))
                    self.log.append(f"job {job.index}: descriptor read {job.ring + 1} answered "
                                    "with an error, the ring halts")
                halted = True
                self.unfetched.add(job.index)
                self.unsent_beats += job.beats
                self.log.append(f"job {job.index} tag {job.desc.tag:#06x}: never fetched")
                continue
            self._complete(model, job)
            self.harq_snapshots.append(model.harq.copy())
        self.ring_halted = halted
        if halted:
            if int(self.config["serial"]):
                raise ValueError("desc_read_err needs serial 0")
            self.expect_completions = len(self.outcomes)

    def _forget_job(self, model, job):
        """A job cut by the soft reset: its output and HARQ writes are unknown."""
        self._check(job)
        if self._access_err(job):
            self.log.append(f"job {job.index} tag {job.desc.tag:#06x}: cut by the soft reset after its "
                            "window check failed")
            return
        if job.desc.harq_en and job.params.legal:
            p = job.params
            self.uncertain.add(job.desc.harq_addr)
            model.harq.undefine(job.desc.harq_addr,
                                buffer_bytes(p.bg, p.zc, max(p.C, 1), job.desc.compand))
        self.log.append(f"job {job.index} tag {job.desc.tag:#06x}: cut by the soft reset")

    def _run_soft_reset(self, model):
        cfg = self.soft_reset
        completed = [j for j in self.main if j.spec.get("complete")]
        if "at_host" in cfg:
            self._run_host_soft_reset(model, cfg["at_host"])
        elif "at_beat" in cfg:
            # The cut packet is that of job K (the first by default), and the jobs before it
            # complete before the reset; nothing after the cut packet is sent
            at_beat = int(cfg["at_beat"])
            order = int(cfg.get("job", 0))
            if not 0 <= order < len(self.main):
                raise ValueError(f"soft_reset job {order} is not a job before the reset")
            target = self.main[order]
            if completed or target.wrong_tags:
                raise ValueError("with at_beat the cut packet is the job's own and only the jobs "
                                 "before it complete")
            if not 0 < at_beat < target.beats:
                raise ValueError(f"at_beat must fall inside the cut packet of {target.beats} beats")
            for job in self.main[:order]:
                self._complete(model, job, "before the soft reset")
            self.sent_main = self.main[:order + 1]
            for job in self.main[order:]:
                self._forget_job(model, job)
            pause = sum(j.beats for j in self.main[:order]) + at_beat
            self.soft_reset_lines += [f"soft_reset_at_beat {pause}"]
            if order:
                self.soft_reset_lines.append(f"soft_reset_after_completions {order}")
            completed = self.main[:order]
        else:
            where = cfg["at_harq_write"]
            target = self.main[int(where["job"])]
            burst = int(where["burst"])
            order = self.main.index(target)
            for job in self.main[:order]:
                if job.spec.get("complete"):
                    self._complete(model, job, "before the soft reset")
                else:
                    # Its HARQ writes were issued before the target's, so they finish
                    self._check(job)
                    self._place_injects(model, job)
                    outcome = model.run(job.desc, job.packets[-1].llrs)
                    self._log_job(job, outcome, "no completion")
            if any(j.desc.harq_en for j in self.main[order + 1:]):
                raise ValueError("jobs after the cut one must not use HARQ")
            if not target.desc.harq_en or not target.params.legal:
                raise ValueError("the cut job needs HARQ")

            # Number the cut job's writes on a copy, then keep what the reset leaves for certain
            self._check(target)
            before = model.harq_bus.writes
            trial = Subsystem(model.z_max, model.compand_build, model.harq.copy())
            trial.harq_bus.writes = before
            outcome = trial.run(target.desc, target.packets[-1].llrs)
            writes = outcome.harq_writes
            data = [t for t in trial.harq_bus.trace if t[0] == "write" and t[4].startswith("data")]
            if not 2 <= burst <= 1 + len(data):
                raise ValueError(f"at_harq_write burst {burst} is not a data write "
                                 f"(2 to {1 + len(data)} of {len(writes)})")
            p, d = target.params, target.desc
            header = Header(state=UPDATING, ndi=d.ndi, bg2=d.bg2, compand=d.compand, C=p.C, zc=p.zc, A=p.A)
            model.harq.write(d.harq_addr, header.pack())
            model.harq.undefine(d.harq_addr + 64, HEADER_BYTES - 64)
            width = column_beats(p.zc, d.compand) * 64
            for r, block in enumerate(outcome.blocks):
                for first, count in runs_of(block.rx_map):
                    model.harq.undefine(column_addr(d.harq_addr, p.bg, p.zc, d.compand, r, first),
                                        count * width)
            self.harq_after_reset = model.harq.copy()
            self.log.append(f"job {target.index} tag {d.tag:#06x}: soft reset at HARQ write "
                            f"{before + burst} (its write {burst} of {len(writes)}), header UPDATING")
            for job in self.main[order + 1:]:
                self._forget_job(model, job)
            self.sent_main = list(self.main)
            self.soft_reset_lines += [
                f"soft_reset_at_harq_aw {before + burst}",
                f"soft_reset_pause_beat {sum(j.beats for j in self.main)}",
            ]
            if completed:
                self.soft_reset_lines.append(f"soft_reset_after_completions {len(completed)}")
            if completed and len(completed) != self.cmpl_size - 1:
                raise ValueError("completions before the reset must fill the completion ring")
            if completed and self.main.index(completed[-1]) + 1 != len(completed):
                raise ValueError("jobs that complete before the reset come first")
        if "at_host" not in cfg and ("at_beat" in cfg or completed or self.main[0] is target):
            self.completions_before_reset = len(completed)
        self._windows_after_soft_reset()

        # Jobs after the reset run from ring entry 0
        for job in self.after:
            if job.desc.harq_en and job.desc.harq_addr in self.uncertain and not job.desc.harq_flush:
                raise ValueError(f"job {job.index}: a buffer cut at an unknown point needs harq_flush")
            if job.desc.harq_en:
                self.uncertain.discard(job.desc.harq_addr)
            self._complete(model, job, "after the soft reset")
        self.soft_reset_lines.append(f"jobs_after_reset {len(self.after)}")

    def _run_host_soft_reset(self, model, where):
        """Soft reset while the last job before it has a host burst open; the others complete."""
        kind = where.get("kind")
        burst = int(where.get("burst", 1))
        if kind not in ("fetch", "output", "completion", "soft", "drain"):
            raise ValueError("soft_reset at_host kind must be fetch, output, completion, soft or drain")
        if where.get("wait") and kind != "fetch":
            raise ValueError("soft_reset at_host wait goes with kind fetch")
        if any(j.spec.get("complete") for j in self.main):
            raise ValueError("soft_reset at_host completes the jobs before the last one by itself")
        before, target = self.main[:-1], self.main[-1]
        self._check(target)
        if not target.params.legal:
            raise ValueError("the job cut at a host burst needs a legal descriptor")
        outputs = soft_bursts = drains = 0
        for job in before:
            outcome = self._complete(model, job, "before the soft reset")
            outputs += len(outcome.out_bursts)
            soft_bursts += len(outcome.soft_bursts)
            if outcome.soft_export:
                drains += job.params.C
        pause = sum(j.beats for j in before)
        if kind == "fetch":
            # Its read data is dropped, so the job never starts
            self.sent_main = list(before)
            self.soft_reset_lines.append(f"soft_reset_at_desc_ar {len(self.main)}")
            if where.get("wait"):
                self.soft_reset_lines.append("soft_reset_desc_wait 1")
            self.log.append(f"job {target.index} tag {target.desc.tag:#06x}: soft reset during "
                            "its descriptor fetch")
            self.completions_before_reset = len(before)
        elif kind in ("soft", "drain"):
            if target.desc.harq_en or not target.desc.soft_en:
                raise ValueError(f"the job cut at a {kind} step needs soft_en and must not use HARQ")
            trial = Subsystem(model.z_max, model.compand_build, model.harq.copy())
            outcome = trial.run(target.desc, target.packets[-1].llrs, self._cmpl_addr(target))
            if kind == "soft":
                own = len(outcome.soft_bursts)
                if not 1 <= burst < own:
                    raise ValueError(f"at_host soft burst {burst} must leave a later burst of the {own} unissued")
                self.soft_reset_lines.append(f"soft_reset_at_soft_aw {soft_bursts + burst}")
                place = f"its soft write {burst} of {own}"
            else:
                block = int(where.get("block", 0))
                if not 0 <= block < target.params.C:
                    raise ValueError(f"at_host drain block {block} is not a block of the {target.params.C}")
                self.soft_reset_lines.append(f"soft_reset_at_drain {drains + block + 1}")
                place = f"the drain of its block {block} of {target.params.C}"
            self.sent_main = list(self.main)
            pause += target.beats
            self._log_job(target, outcome, f"cut at {place}, no completion")
            self.completions_before_reset = len(before)
        elif kind == "output":
            if target.desc.harq_en:
                raise ValueError("the job cut during its output writes must not use HARQ")
            trial = Subsystem(model.z_max, model.compand_build, model.harq.copy())
            outcome = trial.run(target.desc, target.packets[-1].llrs, self._cmpl_addr(target))
            if not 1 <= burst < len(outcome.out_bursts):
                raise ValueError(f"at_host output burst {burst} must leave a later burst of the "
                                 f"{len(outcome.out_bursts)} unissued")
            self.sent_main = list(self.main)
            pause += target.beats
            self.soft_reset_lines.append(f"soft_reset_at_out_aw {outputs + burst}")
            self._log_job(target, outcome, f"cut at its output write {burst} of "
                          f"{len(outcome.out_bursts)}, no completion")
            self.completions_before_reset = len(before)
        else:
            # The open completion write finishes, so the job's output and entry are in memory
            self.sent_main = list(self.main)
            pause += target.beats
            self._complete(model, target, "its completion write finishes in the soft reset")
            self.soft_reset_lines.append(f"soft_reset_at_cmpl_aw {len(self.main)}")
            self.completions_before_reset = len(self.main)
        self.soft_reset_lines += [
            f"soft_reset_pause_beat {pause}",
            f"soft_reset_submit_first {len(before)}",
        ]
        if before:
            self.soft_reset_lines.append(f"soft_reset_after_completions {len(before)}")


    # HARQ windows
    def _setup_windows(self):
        """Window writes of the setup, each with the response the rules give."""
        self.part_lines.append("# setup")
        for entry in self.config.get("windows") or []:
            self._window_writes("setup", entry)

    def _window_writes(self, phase, entry, known=None):
        cell = int(entry["cell"])
        base, limit = int(entry["base"]), int(entry["limit"])
        if cell < self.part.cells and self.part.windows[cell].enable:
            self._part_write(phase, part.window_addr(cell, "ctrl"), 0, 0xF, known)
        writes = [(part.window_addr(cell, field), value) for field, value in (
            ("base_lo", base & 0xFFFFFFFF), ("base_hi", base >> 32),
            ("limit_lo", limit & 0xFFFFFFFF), ("limit_hi", limit >> 32))]
        if int(entry.get("enable", 1)):
            writes.append((part.window_addr(cell, "ctrl"), 1))
        for addr, value in writes:
            if self._part_write(phase, addr, value, 0xF, known) != "none":
                raise ValueError(f"window {cell}: the write of {part.register_name(addr)} is refused, "
                                 "use a write operation to test a refusal")

    def _part_write(self, phase, addr, data, strb, known=None):
        cause = self.part.write(addr, data, strb, known)
        resp = 0 if cause == "none" else 2
        self.part_lines.append(f"{phase} write {addr:#x} {data & 0xFFFFFFFF:#x} {strb:#x} {resp} "
                               f"{part.REFUSE_CAUSES.index(cause)}")
        self.log.append(f"{phase}: {part.register_name(addr)} = {data:#x} (strobes {strb:#x}) "
                        f"{'taken' if cause == 'none' else 'refused, ' + cause}")
        return cause

    def _part_read(self, phase, addr, count_exact=True):
        value = self.part.read(addr)
        mask = 0xFFFFFFFF
        if not count_exact and part.CTRL_BASE <= addr < part.CTRL_BASE + 4 * part.CELL_SLOTS:
            mask &= ~part.COUNT_MASK
        self.part_lines.append(f"{phase} read {addr:#x} {value:#x} {mask:#x}")

    def _buffer_abs(self, buf):
        """Address of a HARQ buffer in the windows of the setup, from its first job."""
        for job in self.jobs:
            if job.spec.get("harq") == buf and job.desc.harq_en:
                if job.check is not None:
                    return job.desc.harq_addr if part.passed(job.check) else job.harq_offset
                window = self.part.windows[job.desc.harq_cell % self.part.cells]
                return ((window.base << part.PAGE_BITS) + job.desc.harq_addr) & part.ADDR_MASK
        return self.harq_addr[buf]

    def _check(self, job, count=True):
        """Window check of a legal HARQ job, once, in descriptor order."""
        d, p = job.desc, job.params
        if job.check is not None or not (p.legal and d.harq_en):
            return
        job.harq_offset = d.harq_addr
        cause, absolute = self.part.check(d.harq_cell, d.harq_addr, part.footprint(p, d.compand))
        job.check = cause
        job.counted = False
        if part.passed(cause):
            d.harq_addr = absolute
            if count:
                self.part.counts[d.harq_cell] += 1
                job.counted = True
            if job.phase != "preload":
                self.part_lines.append(f"buffer {d.harq_cell:#x} {absolute:#x} "
                                       f"{part.footprint(p, d.compand):#x}")
        self.log.append(f"job {job.index}: cell {d.harq_cell} offset {job.harq_offset:#x} "
                        f"{'passes, address ' + hex(absolute) if part.passed(cause) else 'fails: ' + cause}")

    @staticmethod
    def _access_err(job):
        return job.check is not None and not part.passed(job.check)

    def _release(self, job):
        """The job's count is given back, its HARQ traffic has ended."""
        if getattr(job, "counted", False):
            self.part.counts[job.desc.harq_cell] -= 1
            job.counted = False

    def _windows_after_soft_reset(self):
        """Counts cleared, windows kept, then the write held in the reset and the read-back."""
        self.part_lines.append(f"srst_counts {int(any(self.part.counts))}")
        for job in self.jobs:
            job.counted = False
        self.part.counts = [0] * self.part.cells
        held = self.config.get("soft_reset_held_write")
        if held is not None:
            addr = int(held["addr"]) & ~3
            if part.WIN_BASE <= addr < part.CTRL_BASE + 4 * part.CELL_SLOTS:
                if self.part.write(addr, int(held["value"]), 0xF) != "none":
                    raise ValueError("the write held in the soft reset must be taken")
        if self.part_used:
            for cell in list(range(self.part.cells)) + [self.part.cells]:
                for field in ("base_lo", "base_hi", "limit_lo", "limit_hi", "ctrl"):
                    self._part_read("srst", part.window_addr(cell, field))

    def _part_regs(self):
        """Window registers and the HARQ access counter at the end of the case."""
        if not self.part_used:
            return []
        out = []
        for cell in list(range(self.part.cells)) + [self.part.cells, part.CELL_SLOTS - 1]:
            for field in ("base_lo", "base_hi", "limit_lo", "limit_hi", "ctrl"):
                addr = part.window_addr(cell, field)
                out.append((addr, self.part.read(addr), 0xFFFFFFFF))
        errors = sum(o.access_err for o in self.outcomes.values())
        out.append((part.ERR_HARQ_ACC, errors, 0xFFFFFFFF))
        return out

    # Register operations in traffic
    def _run_ops(self, model):
        """Jobs posted, packets let through and window registers written in the case's order.

        The model never guesses the order of a check and a write: a write with a check
        still open, or whose outcome depends on a count that timing decides, fails the case.
        """
        if int(self.config["serial"]):
            raise ValueError("a case with ops runs with serial 0")
        jobs = self.main
        ends, beats = [], 0
        for job in jobs:
            beats += job.beats
            ends.append(beats)
        state = {"posted": 0, "limit": None, "checked": set(), "released": set()}

        def held(job):
            return state["limit"] is not None and state["limit"] < ends[job.ring]

        def live(cell):
            return [j for j in jobs[:state["posted"]] if getattr(j, "counted", False)
                    and j.desc.harq_cell == cell and j.index not in state["released"]]

        def known(cell):
            waiting = live(cell)
            held_jobs = [j for j in waiting if held(j)]
            if held_jobs:
                return len(held_jobs)
            return 0 if not waiting else None

        def exact(cell):
            return all(held(j) for j in live(cell))

        def open_checks():
            return [j.index for j in jobs[:state["posted"]] if j.index not in state["checked"]]

        def release(job):
            if job.index not in state["released"]:
                state["released"].add(job.index)
                self._release(job)

        self.part_lines.append("# run")
        for number, op in enumerate(self.case["ops"]):
            (kind, arg), = op.items()
            where = f"op {number} ({kind})"
            if kind in ("write", "window"):
                pending = open_checks()
                if pending:
                    raise ValueError(f"{where}: jobs {pending} may not have been checked yet")
                if kind == "window":
                    self._window_writes("run", arg, known)
                else:
                    addr = int(arg["addr"]) if "addr" in arg else part.window_addr(int(arg["cell"]), arg["reg"])
                    self._part_write("run", addr, int(arg["value"]), int(arg.get("strb", 0xF)), known)
            elif kind == "read":
                addr = int(arg["addr"]) if "addr" in arg else part.window_addr(int(arg["cell"]), arg["reg"])
                cell = (addr - part.CTRL_BASE) // 4
                self._part_read("run", addr, cell >= self.part.cells or exact(cell))
            elif kind == "post":
                count = int(arg)
                if not state["posted"] < count <= len(jobs):
                    raise ValueError(f"{where}: post {count} after {state['posted']} of {len(jobs)} jobs")
                for job in jobs[state["posted"]:count]:
                    if job.spec.get("inject"):
                        earlier = [j.index for j in jobs[:job.ring] if j.index not in state["released"]]
                        if earlier or count != job.ring + 1:
                            raise ValueError(f"{where}: job {job.index} takes an error response, so it "
                                             "is posted alone after every earlier job has completed")
                    self._complete(model, job, release=False)
                    self.harq_snapshots.append(model.harq.copy())
                state["posted"] = count
                self.part_lines.append(f"run post {count}")
            elif kind == "send":
                if arg == "all":
                    state["limit"] = None
                    self.part_lines.append("run send_all")
                else:
                    state["limit"] = ends[int(arg) - 1] if int(arg) else 0
                    self.part_lines.append(f"run send {state['limit']}")
            elif kind == "wait_count":
                cell = int(arg)
                waiting = live(cell)
                head = next((j.ring for j in jobs[:state["posted"]] if held(j)), None)
                late = [j.index for j in jobs[:state["posted"]] if j.desc.harq_cell == cell
                        and j.index not in state["checked"] and head is not None and j.ring > head]
                if late:
                    raise ValueError(f"{where}: jobs {late} of cell {cell} wait behind a held packet, "
                                     "their checks may not have been made")
                unseen = [j.index for j in jobs[:state["posted"]] if j.desc.harq_cell == cell
                          and part.passed(j.check) and j.index not in state["checked"] and not held(j)]
                if unseen:
                    raise ValueError(f"{where}: jobs {unseen} of cell {cell} may not have been checked, "
                                     "so a count of 0 proves nothing")
                if not exact(cell):
                    if any(held(j) for j in waiting):
                        raise ValueError(f"{where}: the count of cell {cell} depends on timing")
                    for job in waiting:
                        release(job)
                    waiting = []
                last = max((j.ring for j in jobs[:state["posted"]] if j.desc.harq_cell == cell
                            and part.passed(j.check)), default=-1)
                for job in jobs[:last + 1]:
                    state["checked"].add(job.index)
                if not waiting:
                    for job in jobs[:last + 1]:
                        if job.desc.harq_cell == cell:
                            release(job)
                self.part_lines.append(f"run wait_count {cell} {len(waiting)}")
            elif kind == "wait_cmpl":
                count = int(arg)
                if count > state["posted"] or any(held(j) for j in jobs[:count]):
                    raise ValueError(f"{where}: {count} completions need their jobs posted and sent")
                for job in jobs[:count]:
                    state["checked"].add(job.index)
                    release(job)
                self.part_lines.append(f"run wait_cmpl {count}")
            elif kind == "enc_srst":
                self.part_lines.append("run enc_srst")
            elif kind == "cycles":
                self.part_lines.append(f"run cycles {int(arg)}")
            else:
                raise ValueError(f"{where}: unknown operation")
        if state["posted"] != len(jobs):
            raise ValueError(f"ops post {state['posted']} of {len(jobs)} jobs")
        if state["limit"] is not None:
            self.part_lines.append("run send_all")
        for job in jobs:
            release(job)

    # Iteration budget
    @staticmethod
    def _budgeted(job):
        return bool(job.desc.budget_en) and job.params.legal

    @staticmethod
    def _raw_bytes(index, spec):
        """Descriptor bytes that the case sets after the layout, reserved bits included."""
        raw = {int(offset): int(value) for offset, value in (spec.get("raw_bytes") or {}).items()}
        for offset, value in raw.items():
            if not 0 <= offset < DESC_BYTES or not 0 <= value <= 0xFF:
                raise ValueError(f"job {index}: raw_bytes {offset}: {value} is not a descriptor byte")
        return raw

    # Fields a job sets itself, through raw, raw_add or raw_bytes
    RAW_BYTES_OF = {"deadline": range(20, 24), "slot_blocks_after": range(50, 52)}

    def _raw(self, job, key):
        if key in (job.spec.get("raw") or {}) or key in (job.spec.get("raw_add") or {}):
            return True
        touched = self._raw_bytes(job.index, job.spec)
        return any(offset in touched for offset in self.RAW_BYTES_OF.get(key, ()))

    def _cycles(self, job, block, iters):
        d = job.desc
        return budget.block_cycles(job.params.bg, block, iters, self.dual, d.soft_en, d.early_term)

    def _natural_cycles(self, job, block):
        extra = 0
        if block.full_iters == 0:
            extra = budget.t_core(job.params.bg, self.dual) + budget.soft_wait(job.desc.soft_en, job.desc.early_term)
        return self._cycles(job, block, block.full_iters) + extra

    def _size_deadline(self, members, plan, jobs):
        """Deadline, from the TIME base, at which the group needs load times the time at max_iter."""
        if not isinstance(plan, dict) or "load" not in plan:
            raise ValueError(f"deadline {plan!r} is not a number, far or a mapping with load")
        load = float(plan["load"])
        margin = float(plan.get("margin", 2))
        blocks = [(j, b) for j in members if j.index in self.outcomes for b in self.outcomes[j.index].blocks]
        if not blocks or load <= 0:
            raise ValueError("a sized deadline needs decoded blocks and a positive load")
        # A group of fewer blocks than cores keeps the other cores idle
        cores = min(self.cores, len(blocks))
        heavy = sum(self._cycles(j, b, j.desc.max_iter) for j, b in blocks) / cores
        light = sum(self._cycles(j, b, j.desc.min_iter) for j, b in blocks) / cores

        # Fetch and the first packet, then the blocks of earlier jobs at their own counts
        first = members[0]
        earlier = [j for j in jobs[:jobs.index(first)] if j.phase == first.phase and j not in members
                   and j.index in self.outcomes]
        host_lat, harq_lat = self.config["host_lat"][1], self.config["harq_lat"][1]
        gap = min(90.0, float(self.config["stream_gap"]))
        start = 4 * host_lat + 64 + first.beats * 100 / (100 - gap) + (3 * harq_lat if first.desc.harq_en else 0)
        start += sum(self._natural_cycles(j, b) for j in earlier for b in self.outcomes[j.index].blocks) / self.cores
        relative = int(round(start + heavy / load))
        self.log.append(f"slot {first.desc.slot}: {len(blocks)} blocks need {heavy:.0f} cycles at max_iter "
                        f"and {light:.0f} at min_iter on {cores} cores, start {start:.0f}, "
                        f"deadline +{relative}")
        if start + margin * light > relative:
            raise ValueError(f"slot {first.desc.slot}: {margin:g} x {light:.0f} cycles at min_iter do not fit "
                             f"the {relative - start:.0f} cycles before the deadline")
        return relative

    def _resolve_budget(self):
        """Slot counts, deadlines and the reserve, which need the decoded blocks for T_iter."""
        self.time_base = int(self.config["time_base"]) & budget.TIME_MASK
        self.cores = int(self.config["dec_cores"])
        self.dual = int(self.config["dual_issue"])
        jobs = [j for j in self.jobs if j.phase != "preload"]
        groups = {}
        for job in jobs:
            key = (job.phase, int(job.spec["slot"]), repr(job.spec["deadline"]))
            groups.setdefault(key, []).append(job)

        for members in groups.values():
            # Blocks of the later legal descriptors of the group
            for i, job in enumerate(members):
                value = job.spec["slot_blocks_after"]
                if self._raw(job, "slot_blocks_after"):
                    continue
                if value == "auto":
                    job.desc.slot_blocks_after = sum(j.params.C for j in members[i + 1:] if j.params.legal)
                elif not isinstance(value, int):
                    raise ValueError(f"job {job.index}: slot_blocks_after must be a number or auto")
                if not 0 <= job.desc.slot_blocks_after <= 0xFFF:
                    raise ValueError(f"job {job.index}: slot_blocks_after {job.desc.slot_blocks_after} "
                                     "does not fit 12 bits")

            # One deadline for the group
            value = members[0].spec["deadline"]
            if isinstance(value, int) and not isinstance(value, bool):
                relative = value
            elif value == "far":
                relative = budget.FAR
            else:
                relative = self._size_deadline(members, value, jobs)
            for job in members:
                if not self._raw(job, "deadline"):
                    job.desc.deadline = (self.time_base + relative) & budget.TIME_MASK

        # Reserve of one block at its min_iter, and the one a write held by the soft reset sets
        value = self.config["budget_reserve"]
        if value == "auto":
            value = max((self._cycles(j, b, j.desc.min_iter)
                         for j in jobs if self._budgeted(j) and j.index in self.outcomes
                         for b in self.outcomes[j.index].blocks), default=0)
        self.budget_reserve = int(value)
        self.reserve_after = self.budget_reserve
        held = self.config.get("soft_reset_held_write")
        if held is not None:
            if not self.soft_reset or "at_host" in self.soft_reset:
                raise ValueError("soft_reset_held_write needs a soft reset at a beat or a HARQ write")
            self.held_write = (int(held["addr"]), int(held["value"]) & 0xFFFFFFFF)
            if self.held_write[0] & ~3 == regs.BUDGET_RESERVE:
                self.reserve_after = self.held_write[1] & budget.RESERVE_MAX
        for reserve in (self.budget_reserve, self.reserve_after):
            if not 0 <= reserve <= budget.RESERVE_MAX:
                raise ValueError(f"budget_reserve {reserve} does not fit 16 bits")
        if any(self._budgeted(j) for j in jobs):
            self.log.append(f"budget: TIME base {self.time_base:#010x}, reserve {self.budget_reserve} "
                            f"cycles ({self.reserve_after} after a soft reset), {self.cores} cores")

        # Jobs of a deadline sweep, each with TIME loaded before its own doorbell
        sweep = [j for j in jobs if j.spec.get("sweep")]
        self.sweep_role = {}
        if sweep:
            if not int(self.config["serial"]) or self.soft_reset:
                raise ValueError("a deadline sweep needs serial 1 and no soft reset")
            if not all(self._budgeted(j) for j in sweep):
                raise ValueError("every job of a deadline sweep needs the budget and a legal descriptor")
            deadlines = [budget.signed32(j.desc.deadline - self.time_base) for j in sweep]
            if deadlines != sorted(deadlines):
                raise ValueError("the deadlines of a sweep must not decrease")
            for job in sweep:
                self.sweep_role[job.index] = 1
            self.sweep_role[sweep[0].index] = 2
            self.sweep_role[sweep[-1].index] = 3

    def _budget_expectations(self):
        """Lines of expect_jobs.txt: every completion, and the results of budget jobs at each count."""
        cfg = self.config
        quiet = (not int(cfg["backpressure"]) and not int(cfg.get("host_write_backpressure", 0))
                 and not int(cfg.get("cmpl_hold_cycles", 0)) and self.cmpl_size > len(self.outcomes))
        rules = cfg["budget_rules"]
        self.budget_rules = quiet if rules == "auto" else bool(int(rules))
        host_lat, harq_lat = cfg["host_lat"][1], cfg["harq_lat"][1]

        # Largest waiting count of each slot, for the reserve a block can see
        widest = {}
        for job in self.jobs:
            if job.phase != "preload" and job.params.legal:
                slot = job.desc.slot
                widest[slot] = max(widest.get(slot, 0), job.params.C - 1 + job.desc.slot_blocks_after)

        self.job_lines = []
        for k, index in enumerate(self.outcomes):
            job, outcome = self._by_index[index], self.outcomes[index]
            d, p = job.desc, job.params
            C = len(outcome.blocks)
            late = job.spec.get("expect_late")
            late = 2 if late is None else int(bool(late))
            # A soft_en job waits for its soft writes, so the fixed latency does not apply to it
            latency = 0
            beats = -(-d.tbs // 512)
            bounded = quiet and not self.soft_reset and C and job.spec.get("fault") != "long" and \
                all(b.full_iters for b in outcome.blocks)
            if bounded and not d.soft_en:
                latency = 256 + beats + 2 * host_lat + (3 * harq_lat if d.harq_en else 0)
            budgeted = self._budgeted(job)
            self.job_lines.append(
                f"job {k:x} {d.tag:x} {C:x} {int(budgeted)} {d.deadline:x} {d.min_iter:x} "
                f"{outcome.flags & 0xF:x} {late:x} {latency:x} {self.sweep_role.get(index, 0):x}")
            if d.soft_en:
                self.job_lines.append(self._soft_line(k, job, outcome))
            if outcome.soft_export:
                self.job_lines.append(f"softlat {k:x} {int(bool(bounded))} {beats:x} {d.harq_en:x}")
                self.job_lines += self._soft_block_lines(k, job)
            if not budgeted:
                continue

            relative = budget.signed32(d.deadline - self.time_base)
            unit = self.reserve_after if job.phase == "after" else self.budget_reserve
            reserve_max = budget.reserve(widest[d.slot], self.cores, max(self.budget_reserve, self.reserve_after))
            summary = []
            for r, block in enumerate(outcome.blocks):
                bound = budget.iter_bound(p.bg, block.active_ext, self.dual, d.soft_en, d.early_term)
                own = budget.reserve(C - 1 - r + d.slot_blocks_after, self.cores, unit)
                where = budget.window(relative, bound, reserve_max, self.max_cycles, budget.t_tail(d.soft_en))
                self.job_lines.append(f"block {k:x} {r:x} {bound:x} {own:x}")
                counts = budget.block_counts(block, d.min_iter, where)
                summary.append(f"{where} {counts[0].count}..{counts[-1].count}")
                for result in counts:
                    share = budget.crc_share(p, r, result.bits)
                    self.job_lines.append(f"count {k:x} {r:x} {result.count:x} {result.full:x} "
                                          f"{int(result.crc_ok)} {int(result.stop)} {share:x}")
                    first, values, _ = budget.output_share(p, r, result.bits)
                    image = ByteMemory()
                    image.write(d.out_addr + first, values)
                    for addr, mask, data in image.beats():
                        self.job_lines.append(f"bits {k:x} {r:x} {result.count:x} {addr:x} {mask:016x} "
                                              f"{beat_hex(data)}")
                    if outcome.soft_export:
                        self.job_lines += self._soft_count_lines(k, job, r, block, result.count)
            self.log.append(f"job {job.index}: budget deadline {relative:+d}, min_iter {d.min_iter}, "
                            f"counts {', '.join(summary)}")

        # Soft-output jobs that the soft reset cut after their packet was sent, in descriptor order
        if self.soft_reset:
            for job in self.sent_main:
                if job.desc.soft_en and job.index not in self.outcomes:
                    self.job_lines.append(self._soft_line(0xFFFFFFFF, job))

    def _descriptor_bytes(self, job):
        packed = bytearray(job.desc.copy(harq_addr=job.harq_offset if job.check is not None
                                         else job.desc.harq_addr).pack())
        for offset, value in self._raw_bytes(job.index, job.spec).items():
            packed[offset] = value
        return np.frombuffer(bytes(packed), dtype=np.uint8)

    def _expect_output(self, desc, outcome):
        data = np.frombuffer(outcome.out_bytes, dtype=np.uint8)
        end = desc.out_addr + len(data)
        tail = _align(end, 64) - end
        self.host.write(desc.out_addr, np.concatenate([data, np.zeros(tail, dtype=np.uint8)]))

        # A burst answered with an error leaves the memory as it was, which is zero
        for addr, beats, err in outcome.out_bursts:
            if err:
                self.host.write(addr, np.zeros(beats * 64, dtype=np.uint8))

    def _check_soft_order(self, job, outcome):
        """The job's soft stream against py3gpp's order, before any vector is written."""
        p, d = job.params, job.desc
        images = soft.job_images(p, [b.soft for b in outcome.blocks], d.soft_mode)
        stream = soft.check_order(p, d, images).astype(np.int8).tobytes()
        if stream != outcome.soft_bytes:
            raise AssertionError(f"job {job.index}: soft stream differs from its own images")
        self.log.append(f"job {job.index}: soft order of {d.g} bytes checked against py3gpp")

    def _expect_soft(self, desc, outcome):
        """G soft bytes at soft_addr and zeros to the end of the last beat, as for the output."""
        data = np.frombuffer(outcome.soft_bytes, dtype=np.uint8)
        end = desc.soft_addr + len(data)
        tail = _align(end, 64) - end
        self.host.write(desc.soft_addr, np.concatenate([data, np.zeros(tail, dtype=np.uint8)]))
        for addr, beats, err in outcome.soft_bursts:
            if err:
                self.host.write(addr, np.zeros(beats * 64, dtype=np.uint8))

    @staticmethod
    def _soft_line(k, job, outcome=None):
        d, p = job.desc, job.params
        legal = int(outcome.soft_export) if outcome else int(bool(d.soft_en) and p.legal)
        last = p.E(p.C - 1) if legal else 0
        return f"soft {k:x} {d.soft_addr:x} {d.g:x} {d.soft_mode:x} {-(-d.g // 64):x} {last:x} {legal:x}"

    @staticmethod
    def _soft_block_lines(k, job):
        """Inputs of the read-out time R(x) of every block, for the soft completion bound."""
        d, p = job.desc, job.params
        return [f"softblk {k:x} {r:x} {d.qm:x} {p.E(r):x} {p.Ncb:x} {p.fillers_below_ncb:x}"
                for r in range(p.C)]

    @staticmethod
    def _soft_count_lines(k, job, r, block, count):
        """Soft bytes of block r after count iterations; the last block adds the zero tail of its beat."""
        d, p = job.desc, job.params
        start = d.soft_addr + soft.block_byte_offset(p, r)
        values = soft.block_soft_bytes(p, block.soft, p.E(r), d.qm, d.soft_mode, count).view(np.uint8)
        if r == p.C - 1:
            end = start + len(values)
            values = np.concatenate([values, np.zeros(_align(end, 64) - end, dtype=np.uint8)])
        image = ByteMemory()
        image.write(start, values)
        return [f"softbits {k:x} {r:x} {count:x} {addr:x} {mask:016x} {beat_hex(data)}"
                for addr, mask, data in image.beats()]

    def _log_job(self, job, outcome, label=""):
        p, d = job.params, job.desc
        label = f" ({label})" if label else ""
        if outcome.desc_err:
            self.log.append(f"job {job.index} tag {d.tag:#06x}{label}: descriptor error {p.errors}")
            return
        blocks = " ".join(f"{int(b.crc_ok)}/{b.iters}" for b in outcome.blocks)
        self.log.append(
            f"job {job.index} tag {d.tag:#06x}{label}: bg{p.bg} A {p.A} C {p.C} K' {p.Kp} Zc {p.zc} "
            f"F {p.F} Ncb {p.Ncb} k0 {p.k0} E {p.e_lo}/{p.e_hi} qm {d.qm} nl {d.nl} rv {d.rv} "
            f"harq {d.harq_en} flush {int(outcome.harq_flushed)} flags {outcome.flags:#04x} "
            f"blocks crc/iters {blocks} kernel_final {[int(b.kernel_final) for b in outcome.blocks]} "
            f"active {[len(b.active_ext) for b in outcome.blocks]}")

    # Files
    def _max_cycles(self):
        total = 20000
        lat = max(self.config["host_lat"][1], self.config["harq_lat"][1])
        slow = 100.0 / max(10.0, 100.0 - float(self.config["backpressure"]))
        write_hold = int(self.config.get("host_write_backpressure", 0))
        if not 0 <= write_hold <= 99:
            raise ValueError("host_write_backpressure must be 0 to 99 percent")
        for job in self.jobs:
            outcome = self.outcomes.get(job.index)
            total += job.beats * 2 + 8 * lat
            if write_hold:
                total += (-(-job.desc.tbs // 512) + 8) * 100 // (100 - write_hold)
            p = job.params

            # Soft output: the drain of every block, its read-out and the write beats
            if job.desc.soft_en and p.legal:
                soft_beats = -(-p.G // 64)
                total += p.C * 100 + 2 * soft_beats + 8 * lat
                if write_hold:
                    total += (soft_beats + 8) * 100 // (100 - write_hold)
            blocks = outcome.blocks if outcome else []
            if not outcome and p.legal and job.phase != "preload":
                total += p.C * (8 * (80 + 8 * 42) + 1000)
            for block in blocks:
                rows = 4 + len(block.active_ext)
                circulants = 80 + 8 * len(block.active_ext) if p.bg == 1 else 40 + 6 * len(block.active_ext)
                total += block.iters * (circulants + 12 * rows) + 1000
                total += 3 * (block.E // 64) + 4 * 66 * -(-p.zc // 64) + 8 * lat
        if self.enc:
            total += self.enc.cycles(lat)
        return int(self.config.get("max_cycles", 0)) or int(3 * slow * total)

    def write(self, outdir):
        out = Path(outdir)
        out.mkdir(parents=True, exist_ok=True)
        cfg = self.config
        submitted = self.main
        lines = [
            f"desc_base {self.desc_base:#x}",
            f"desc_size {self.desc_size}",
            f"cmpl_base {self.cmpl_base:#x}",
            f"cmpl_size {self.cmpl_size}",
            f"num_jobs {len(submitted)}",
            f"serial {int(cfg['serial'])}",
            f"host_lat_min {cfg['host_lat'][0]}",
            f"host_lat_max {cfg['host_lat'][1]}",
            f"harq_lat_min {cfg['harq_lat'][0]}",
            f"harq_lat_max {cfg['harq_lat'][1]}",
            f"backpressure {int(cfg['backpressure'])}",
            f"stream_gap {int(cfg['stream_gap'])}",
            f"seed {self.seed}",
            f"early_term_any {int(any(j.desc.early_term for j in self.jobs))}",
            f"irq_enable {int(cfg['irq_enable']) | (self.enc.irq_bits() if self.enc else 0):#x}",
        ]
        if cfg.get("host_write_backpressure"):
            lines.append(f"host_write_backpressure {int(cfg['host_write_backpressure'])}")
        if cfg.get("harq_write_lat"):
            lines += [f"harq_write_lat_min {cfg['harq_write_lat'][0]}",
                      f"harq_write_lat_max {cfg['harq_write_lat'][1]}"]
        if cfg.get("inject"):
            lines.append(f"inject {cfg['inject']}")
        for kind, index, owner, n in self.injects:
            if kind == "desc_rresp_err" or self.case.get("ops"):
                # With ops every earlier job has ended, so the memory model's count is exact
                lines.append(f"inject {kind} {index}")
            else:
                # Counted from the job's submission, so that a difference in an earlier job's
                # burst count does not move the error onto another burst
                lines.append(f"inject_job {kind} {self._by_index[owner].ring} {n}")
        if self.expect_completions is not None:
            lines.append(f"expect_completions {self.expect_completions}")
        if self.unsent_beats:
            lines.append(f"unsent_beats {self.unsent_beats}")
        lines += self.soft_reset_lines
        if self.completions_before_reset is not None:
            lines.append(f"completions_before_reset {self.completions_before_reset}")
        if self.refill:
            lines.append("desc_refill 1")
        if cfg.get("irq_race"):
            lines.append("irq_race 1")
        if cfg.get("reg_delay_max") is not None:
            lines.append(f"reg_delay_max {int(cfg['reg_delay_max'])}")
        if cfg.get("cmpl_hold_cycles"):
            lines.append(f"cmpl_hold_cycles {int(cfg['cmpl_hold_cycles'])}")
        lines += [
            f"time_base {self.time_base:#x}",
            f"budget_reserve {self.budget_reserve}",
            f"budget_rules {int(self.budget_rules)}",
        ]
        if self.sweep_role:
            lines.append("time_each_job 1")
        if getattr(self, "held_write", None):
            lines += [f"soft_reset_held_addr {self.held_write[0]:#x}",
                      f"soft_reset_held_value {self.held_write[1]:#x}"]
        for key in ("min_budget_stops", "max_budget_stops"):
            if cfg.get(key) is not None:
                lines.append(f"{key} {int(cfg[key])}")
        if self.enc:
            lines += self.enc.config_lines()
            lines += [f"loopback_job {k}" for k, spec in enumerate(self.specs) if spec.get("loopback") is not None]
        lines.append(f"max_cycles {self.max_cycles}")
        (out / "config.txt").write_text("\n".join(lines) + "\n")
        (out / "expect_jobs.txt").write_text("\n".join(self.job_lines) + "\n")

        # Extra simulator arguments, read by the Makefile
        sim_args = out / "sim_args"
        if self.case.get("sim_args"):
            sim_args.write_text(str(self.case["sim_args"]).strip() + "\n")
        elif sim_args.exists():
            sim_args.unlink()

        # Descriptor rings, before and after a soft reset. When the jobs outnumber the ring, the
        # testbench writes each descriptor into its entry before its doorbell.
        if self.refill:
            with open(out / "descriptors.hex", "w") as f:
                for job in self.main:
                    addr = self.desc_base + DESC_BYTES * (job.ring % self.desc_size)
                    f.write(f"{addr:016x} {beat_hex(self._descriptor_bytes(job))}\n")
        for name, jobs in (("host_init.hex", [] if self.refill else self.main),
                           ("host_after_reset.hex", self.after)):
            ring = ByteMemory()
            for job in jobs:
                ring.write(self.desc_base + DESC_BYTES * (job.ring % self.desc_size), self._descriptor_bytes(job))
            if self.enc and name == "host_init.hex":
                for addr, mask, data in self.enc.init.beats():
                    ring.write(addr, data)
            if jobs or name == "host_init.hex":
                _write_memory(out / name, ring, with_mask=False)
        _write_memory(out / "harq_init.hex", self.harq_init, with_mask=False)

        # Stream: with a soft reset, the packets sent before it and then those of the later jobs
        sent = (getattr(self, "sent_main", self.main) + self.after) if self.soft_reset else self.main
        if self.stalled:
            sent = [j for j in sent if j is not self.stalled]
        with open(out / "llr.hex", "w") as f:
            for job in sent:
                # The testbench builds a loopback packet from the design's own output
                if job.spec.get("loopback") is not None:
                    continue
                for packet in job.packets:
                    lanes = packet.llrs.astype(np.int8).view(np.uint8)
                    beats = len(lanes) // BEAT_LLRS
                    for b in range(beats):
                        data = lanes[b * BEAT_LLRS:(b + 1) * BEAT_LLRS]
                        f.write(f"{packet.tag:04x} {int(b == beats - 1)} {beat_hex(data)}\n")

        _write_memory(out / "expect_host.hex", self.host, with_mask=True)
        _write_memory(out / "expect_harq.hex", self.harq, with_mask=True)
        if self.case.get("check_bursts"):
            if not int(cfg["serial"]) or self.soft_reset:
                raise ValueError("check_bursts needs serial 1 and no soft reset")
            with open(out / "expect_harq_bursts.txt", "w") as f:
                for kind, _, addr, beats, what, _ in self.harq_bus_trace:
                    f.write(f"{addr:016x} {beats:x} {int(kind == 'write')}\n")
        if self.harq_after_reset is not None:
            _write_memory(out / "expect_harq_after_reset.hex", self.harq_after_reset, with_mask=True)
        if int(cfg["serial"]):
            for k, snapshot in enumerate(self.harq_snapshots):
                _write_memory(out / f"expect_harq_{k}.hex", snapshot, with_mask=True)

        # Registers at the end of the case; the soft reset keeps counters and clears the rings
        done = list(self.outcomes.values())
        last = self.after if self.soft_reset else submitted
        fetched = len(last) if self.expect_completions is None else self.expect_completions
        completed = fetched
        if self.stalled:
            fetched = len(submitted)
        sent_jobs = [j for j in sent if j.index not in self.unfetched]
        tag_drops = sum(j.wrong_tags for j in sent_jobs)
        after_tag_drops = sum(j.wrong_tags for j in self.after) if self.soft_reset else tag_drops
        host_write_errors = sum(int(o.out_err or o.soft_err) + int(o.cmpl_write_err) for o in done)
        cmpl_write_err = any(o.cmpl_write_err for o in done)

        # A soft_en job cut by a soft reset may have read out some of its blocks
        soft_blocks = sum(o.params.C for o in done if o.soft_export)
        soft_cut = any(j.desc.soft_en and j.params.legal and j.index not in self.outcomes for j in sent)

        # In interrupt mode the testbench clears every cause it reads, so only
        # the counter tells whether a packet was dropped
        irq_mode = int(cfg["irq_enable"]) & (1 << regs.IRQ_CMPL)
        irq_mask = 0 if irq_mode else (1 << regs.IRQ_RING_HALT) | (1 << regs.IRQ_CMPL_WRITE_ERR) | (1 << regs.IRQ_TAG_DROP)
        if irq_mode and not self.ring_halted and not cmpl_write_err:
            irq_mask = (1 << regs.IRQ_RING_HALT) | (1 << regs.IRQ_CMPL_WRITE_ERR)
        irq_value = (int(after_tag_drops > 0) << regs.IRQ_TAG_DROP
                     | int(self.ring_halted) << regs.IRQ_RING_HALT
                     | int(cmpl_write_err) << regs.IRQ_CMPL_WRITE_ERR)
        expect = [
            (regs.ID, regs.ID_VALUE, 0xFFFFFFFF),
            (regs.VERSION, regs.VERSION_VALUE, 0xFFFFFFFF),
            (regs.DESC_CONS, fetched % self.desc_size, 0xFFFFFFFF),
            (regs.CMPL_PROD, completed % self.cmpl_size, 0xFFFFFFFF),
            (regs.ERR_TAG, tag_drops, 0xFFFFFFFF),
            (regs.ERR_DESC, sum(o.desc_err for o in done), 0xFFFFFFFF),
            (regs.ERR_LENGTH, sum(o.len_err for o in done), 0xFFFFFFFF),
            (regs.ERR_HARQ, sum(o.harq_err for o in done), 0xFFFFFFFF),
            (regs.ERR_WRITE, host_write_errors, 0xFFFFFFFF),
            (regs.STATUS, int(self.ring_halted) << 2 | int(cmpl_write_err) << 3, 0xC),
            (regs.IRQ_STATUS, irq_value & irq_mask, irq_mask),
            (regs.PERF_SOFT_BLOCKS, 0 if soft_cut else soft_blocks, 0 if soft_cut else 0xFFFFFFFF),
        ]
        if self.part_used:
            if not irq_mode:
                expect.append((regs.IRQ_STATUS, int(any(o.access_err for o in done)) << part.IRQ_HARQ_ACC,
                               1 << part.IRQ_HARQ_ACC))
            expect += self._part_regs()
        if self.enc:
            expect = self._merge_encode_regs(expect)
            self.enc.write_files(out)
        (out / "expect_regs.txt").write_text(
            "".join(f"{addr:03x} {value:08x} {mask:08x}\n" for addr, value, mask in expect))
        (out / "model_log.txt").write_text("\n".join(self.log) + "\n")
        (out / "part.txt").write_text("\n".join(self.part_lines + self._check_lines()) + "\n")

    def _check_lines(self):
        """Window check of every completion, in completion order, for the cover points."""
        lines = []
        for k, index in enumerate(self.outcomes):
            job = self._by_index[index]
            cause = part.CHECK_CAUSES.index(job.check) if job.check is not None else len(part.CHECK_CAUSES)
            lines.append(f"check {k:#x} {job.desc.harq_cell:#x} {cause}")
        return lines

    def _merge_encode_regs(self, expect):
        """Encode bits of STATUS and IRQ_STATUS with the decode ones, then the encode registers."""
        merged = []
        for addr, value, mask in expect:
            if addr == regs.STATUS:
                extra, extra_mask = self.enc.status()
            elif addr == regs.IRQ_STATUS:
                extra, extra_mask = self.enc.irq_status()
            else:
                extra, extra_mask = 0, 0
            merged.append((addr, value | extra, mask | extra_mask))
        return merged + self.enc.register_lines()


def _write_memory(path, mem, with_mask):
    with open(path, "w") as f:
        for addr, mask, data in mem.beats():
            if with_mask:
                f.write(f"{addr:016x} {mask:016x} {beat_hex(data)}\n")
            else:
                f.write(f"{addr:016x} {beat_hex(data)}\n")


def generate(case, name, outdir, report=print, build="default"):
    """Build every file of a case into outdir and return the builder."""
    builder = CaseBuilder(case, name, build)
    report(f"{name}: preparing {len(builder.specs)} jobs")
    builder.prepare()
    report(f"{name}: running the model")
    builder.run()
    for line in builder.log:
        report(f"  {line}")
    builder.write(outdir)
    report(f"{name}: wrote {outdir}")
    return builder
