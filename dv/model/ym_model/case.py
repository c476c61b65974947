# Test-case generation from a case definition

import math
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

from . import regs, tables
from .derive import code_block_geometry, derive
from .descriptor import DESC_BYTES, Descriptor
from .harq import buffer_bytes
from .memory import ByteMemory, beat_hex
from .system import CMPL_BYTES, Subsystem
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
}

JOB_KEYS = set(JOB_DEFAULTS) | {
    "A", "G", "E", "harq", "snr_db", "error_free", "seed", "tag", "cookie", "fault",
    "raw", "raw_add", "new_data", "packet_beats", "name",
}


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


def _rng(seed, *salt):
    return np.random.default_rng([int(seed)] + [int(s) for s in salt])


def _job_spec(raw, defaults, index):
    spec = dict(JOB_DEFAULTS)
    spec.update(defaults or {})
    spec.update(raw)
    unknown = set(spec) - JOB_KEYS
    if unknown:
        raise ValueError(f"job {index}: unknown keys {sorted(unknown)}")
    if "A" not in spec:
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
    )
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
    def __init__(self, case, name):
        self.name = name
        self.config = dict(CONFIG_DEFAULTS)
        self.config.update(case.get("config") or {})
        self.case = case
        self.seed = int(self.config["seed"])
        defaults = case.get("defaults") or {}
        listed = list(case.get("jobs") or [])
        if case.get("random_jobs"):
            listed += random_jobs(case["random_jobs"])
        self.specs = [_job_spec(job, defaults, k) for k, job in enumerate(listed)]
        self.jobs = []
        self.log = []

    # Addresses
    def _layout(self, descs):
        num = len(descs)
        self.desc_size = max(int(self.config.get("desc_size", 0)), num + 1)
        self.cmpl_size = int(self.config.get("cmpl_size", 0)) or num + 1
        self.desc_base = DESC_BASE
        self.cmpl_base = _align(self.desc_base + DESC_BYTES * self.desc_size) + PAGE
        out = max(OUT_BASE, _align(self.cmpl_base + CMPL_BYTES * self.cmpl_size) + PAGE)
        for spec, desc in zip(self.specs, descs):
            desc.out_addr = out + int(spec["out_offset"])
            out = _align(desc.out_addr + -(-desc.tbs // 8) + 64) + PAGE
        self.harq_addr = {}
        sizes = {}
        for spec, desc in zip(self.specs, descs):
            if not desc.harq_en:
                continue
            p = derive(desc)
            bg, zc, C = p.bg, p.zc or 2, max(p.C, 1)
            sizes[spec["harq"]] = max(sizes.get(spec["harq"], 0), buffer_bytes(bg, zc, C, desc.compand))
        addr = HARQ_BASE
        for buf in sorted(sizes):
            self.harq_addr[buf] = addr
            addr = _align(addr + sizes[buf]) + PAGE
        for spec, desc in zip(self.specs, descs):
            if desc.harq_en:
                desc.harq_addr = self.harq_addr[spec["harq"]]

    # Job preparation
    def prepare(self):
        descs = []
        for k, spec in enumerate(self.specs):
            if spec["harq_en"] and "harq" not in spec:
                raise ValueError(f"job {k}: harq_en needs a harq buffer id")
            descs.append(_nominal_desc(spec, k, self.seed))
        self._layout(descs)

        processes = {}
        for k, (spec, desc) in enumerate(zip(self.specs, descs)):
            for key, value in (spec.get("raw") or {}).items():
                if not hasattr(desc, key):
                    raise ValueError(f"job {k}: raw field {key} is not a descriptor field")
                setattr(desc, key, value)
            for key, value in (spec.get("raw_add") or {}).items():
                setattr(desc, key, getattr(desc, key) + value)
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
            processes[pid] = (desc.ndi, (desc.bg2, desc.tbs), bits)
            job.info_bits = bits

            # Encoding, rate matching and channel
            _, coded = encode_tb(bits, p.bg)
            tx = rate_match_tb(coded, p, desc)
            llrs = _llrs_from_bits(tx, spec, rng)
            beats = -(-p.G // BEAT_LLRS)
            if spec.get("fault") == "short":
                beats = max(1, beats - int(spec["fault_beats"]))
            elif spec.get("fault") == "long":
                beats += int(spec["fault_beats"])
            job.packets.append(Packet(desc.tag, _packet_lanes(llrs, beats, rng)))
            self.jobs.append(job)

    # Model run
    def run(self):
        harq = ByteMemory()
        self.harq_init = ByteMemory()
        if self.config["harq_init"] == "random":
            rng = _rng(self.seed, 11)
            for buf, addr in self.harq_addr.items():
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
        self.outcomes = []
        for job in self.jobs:
            own = job.packets[-1]
            outcome = model.run(job.desc, own.llrs)
            self.outcomes.append(outcome)
            if not outcome.desc_err:
                self._expect_output(job.desc, outcome)
            slot = job.index % self.cmpl_size
            self.host.write(self.cmpl_base + CMPL_BYTES * slot, outcome.completion)
            self.harq_snapshots.append(harq.copy())
            self._log_job(job, outcome)
        self.harq = harq

    def _expect_output(self, desc, outcome):
        data = np.frombuffer(outcome.out_bytes, dtype=np.uint8)
        end = desc.out_addr + len(data)
        tail = _align(end, 64) - end
        self.host.write(desc.out_addr, np.concatenate([data, np.zeros(tail, dtype=np.uint8)]))

    def _log_job(self, job, outcome):
        p, d = job.params, job.desc
        if outcome.desc_err:
            self.log.append(f"job {job.index} tag {d.tag:#06x}: descriptor error {p.errors}")
            return
        blocks = " ".join(f"{int(b.crc_ok)}/{b.iters}" for b in outcome.blocks)
        self.log.append(
            f"job {job.index} tag {d.tag:#06x}: bg{p.bg} A {p.A} C {p.C} K' {p.Kp} Zc {p.zc} "
            f"F {p.F} Ncb {p.Ncb} k0 {p.k0} E {p.e_lo}/{p.e_hi} qm {d.qm} nl {d.nl} rv {d.rv} "
            f"harq {d.harq_en} flush {int(outcome.harq_flushed)} flags {outcome.flags:#04x} "
            f"blocks crc/iters {blocks} kernel_final {[int(b.kernel_final) for b in outcome.blocks]} "
            f"active {[len(b.active_ext) for b in outcome.blocks]}")

    # Files
    def _max_cycles(self):
        total = 20000
        lat = max(self.config["host_lat"][1], self.config["harq_lat"][1])
        slow = 100.0 / max(10.0, 100.0 - float(self.config["backpressure"]))
        for job, outcome in zip(self.jobs, self.outcomes):
            total += sum(len(pk.llrs) for pk in job.packets) // BEAT_LLRS * 2
            total += 8 * lat
            p = job.params
            for block in outcome.blocks:
                rows = 4 + len(block.active_ext)
                circulants = 80 + 8 * len(block.active_ext) if p.bg == 1 else 40 + 6 * len(block.active_ext)
                total += block.iters * (circulants + 12 * rows) + 1000
                total += 3 * (block.E // 64) + 4 * 66 * -(-p.zc // 64) + 8 * lat
        return int(self.config.get("max_cycles", 0)) or int(3 * slow * total)

    def write(self, outdir):
        out = Path(outdir)
        out.mkdir(parents=True, exist_ok=True)
        cfg = self.config
        lines = [
            f"desc_base {self.desc_base:#x}",
            f"desc_size {self.desc_size}",
            f"cmpl_base {self.cmpl_base:#x}",
            f"cmpl_size {self.cmpl_size}",
            f"num_jobs {len(self.jobs)}",
            f"serial {int(cfg['serial'])}",
            f"host_lat_min {cfg['host_lat'][0]}",
            f"host_lat_max {cfg['host_lat'][1]}",
            f"harq_lat_min {cfg['harq_lat'][0]}",
            f"harq_lat_max {cfg['harq_lat'][1]}",
            f"backpressure {int(cfg['backpressure'])}",
            f"stream_gap {int(cfg['stream_gap'])}",
            f"seed {self.seed}",
            f"early_term_any {int(any(j.desc.early_term for j in self.jobs))}",
            f"irq_enable {int(cfg['irq_enable']):#x}",
        ]
        if cfg.get("inject"):
            lines.append(f"inject {cfg['inject']}")
        lines.append(f"max_cycles {self._max_cycles()}")
        (out / "config.txt").write_text("\n".join(lines) + "\n")

        # Descriptor ring
        ring = ByteMemory()
        for job in self.jobs:
            slot = job.index % self.desc_size
            ring.write(self.desc_base + DESC_BYTES * slot, job.desc.pack())
        _write_memory(out / "host_init.hex", ring, with_mask=False)
        _write_memory(out / "harq_init.hex", self.harq_init, with_mask=False)

        # Stream
        with open(out / "llr.hex", "w") as f:
            for job in self.jobs:
                for packet in job.packets:
                    lanes = packet.llrs.astype(np.int8).view(np.uint8)
                    beats = len(lanes) // BEAT_LLRS
                    for b in range(beats):
                        data = lanes[b * BEAT_LLRS:(b + 1) * BEAT_LLRS]
                        f.write(f"{packet.tag:04x} {int(b == beats - 1)} {beat_hex(data)}\n")

        _write_memory(out / "expect_host.hex", self.host, with_mask=True)
        _write_memory(out / "expect_harq.hex", self.harq, with_mask=True)
        if int(cfg["serial"]):
            for k, snapshot in enumerate(self.harq_snapshots):
                _write_memory(out / f"expect_harq_{k}.hex", snapshot, with_mask=True)

        # Registers at the end of the case
        num = len(self.jobs)
        tag_drops = sum(j.wrong_tags for j in self.jobs)

        # In interrupt mode the testbench clears every cause it reads, so only
        # the counter tells whether a packet was dropped
        irq_mask = (1 << regs.IRQ_RING_HALT) | (1 << regs.IRQ_CMPL_WRITE_ERR)
        if not int(cfg["irq_enable"]) & (1 << regs.IRQ_CMPL):
            irq_mask |= 1 << regs.IRQ_TAG_DROP
        expect = [
            (regs.ID, regs.ID_VALUE, 0xFFFFFFFF),
            (regs.VERSION, regs.VERSION_VALUE, 0xFFFFFFFF),
            (regs.DESC_CONS, num % self.desc_size, 0xFFFFFFFF),
            (regs.CMPL_PROD, num % self.cmpl_size, 0xFFFFFFFF),
            (regs.ERR_TAG, tag_drops, 0xFFFFFFFF),
            (regs.ERR_DESC, sum(o.desc_err for o in self.outcomes), 0xFFFFFFFF),
            (regs.ERR_LENGTH, sum(o.len_err for o in self.outcomes), 0xFFFFFFFF),
            (regs.ERR_HARQ, 0, 0xFFFFFFFF),
            (regs.ERR_WRITE, 0, 0xFFFFFFFF),
            (regs.STATUS, 0, 0xC),
            (regs.IRQ_STATUS, (int(tag_drops > 0) << regs.IRQ_TAG_DROP) & irq_mask, irq_mask),
        ]
        (out / "expect_regs.txt").write_text(
            "".join(f"{addr:03x} {value:08x} {mask:08x}\n" for addr, value, mask in expect))
        (out / "model_log.txt").write_text("\n".join(self.log) + "\n")


def _write_memory(path, mem, with_mask):
    with open(path, "w") as f:
        for addr, mask, data in mem.beats():
            if with_mask:
                f.write(f"{addr:016x} {mask:016x} {beat_hex(data)}\n")
            else:
                f.write(f"{addr:016x} {beat_hex(data)}\n")


def generate(case, name, outdir, report=print):
    """Build every file of a case into outdir and return the builder."""
    builder = CaseBuilder(case, name)
    report(f"{name}: preparing {len(builder.specs)} jobs")
    builder.prepare()
    report(f"{name}: running the model")
    builder.run()
    for line in builder.log:
        report(f"  {line}")
    builder.write(outdir)
    report(f"{name}: wrote {outdir}")
    return builder
