# Encode jobs of a test case

from dataclasses import dataclass

import numpy as np

from . import regs
from .enc_reference import reference_bits
from .encoder import (CMPL_BYTES, DESC_BYTES, EncDescriptor, Encoder, EncRegisters, derive_encode,
                      encode_tb, last_beat_bytes, payload_bits, run_beats)
from .memory import BEAT, ByteMemory, beat_hex

PAGE = 4096
ENC_BASE = 0x0400_0000
FILL = 0x5A
REGION_CAP = 16 * PAGE
LLR_SAT = 127

ENC_JOB_DEFAULTS = {
    "bg": 1,
    "qm": 2,
    "nl": 1,
    "rv": 0,
    "lbrm": 0,
    "tbs_lbrm": 0,
    "out_offset": 0,
    "tb_offset": 0,
    "payload": "random",
}

ENC_JOB_KEYS = set(ENC_JOB_DEFAULTS) | {
    "A", "G", "E", "seed", "tag", "cookie", "raw", "raw_add", "raw_bytes", "inject", "desc_read_err",
    "out_addr", "tb_addr", "name",
}

# Error responses by the memory model's kind, each counted over the bursts of one ID
INJECT_BUS = {"payload_rresp_err": "payload_bus", "enc_out_bresp_err": "out_bus", "enc_cmpl_bresp_err": "cmpl_bus"}

RESET_KINDS = {"payload": "enc_soft_reset_at_payload_ar", "output": "enc_soft_reset_at_out_aw",
               "completion": "enc_soft_reset_at_cmpl_aw"}

DONE, ILLEGAL, CUT = 1, 0, 2


def _align(value, step=PAGE):
    return -(-value // step) * step


@dataclass
class EncJob:
    index: int
    spec: dict
    desc: EncDescriptor
    params: object
    payload: np.ndarray = None      # A / 8 bytes in host memory


class EncodeCase:
    def __init__(self, case, config, seed, name):
        self.name = name
        self.config = config
        self.seed = seed
        defaults = dict(ENC_JOB_DEFAULTS)
        defaults.update(case.get("enc_defaults") or {})
        self.specs = []
        for k, raw in enumerate(case.get("enc_jobs") or []):
            spec = dict(defaults)
            for size in ("G", "E"):
                if size in raw:
                    spec.pop("E" if size == "G" else "G", None)
            spec.update(raw)
            unknown = set(spec) - ENC_JOB_KEYS
            if unknown:
                raise ValueError(f"encode job {k}: unknown keys {sorted(unknown)}")
            if "A" not in spec:
                raise ValueError(f"encode job {k}: A is required")
            self.specs.append(spec)
        self.jobs = []
        self.reset = dict(config.get("enc_soft_reset") or {})
        self.serial = int(config.get("enc_serial", 0))
        self.irq = int(config.get("enc_irq", 1))
        if self.reset and self.serial:
            raise ValueError(f"{name}: an encode soft reset needs enc_serial 0")

    # Descriptors, payloads and addresses
    def _nominal(self, k, spec):
        desc = EncDescriptor(tag=spec.get("tag", 0x200 + k), bg2=int(spec["bg"] == 2), lbrm=spec["lbrm"],
                             qm=spec["qm"], nl=spec["nl"], rv=spec["rv"], tbs=spec["A"],
                             tbs_lbrm=spec["tbs_lbrm"],
                             cookie=spec.get("cookie", (self.seed << 32) | (0xE0C00000 + k)))
        if "G" in spec:
            desc.g = spec["G"]
        elif "E" in spec:
            geo = derive_encode(desc.copy(g=spec["qm"] * spec["nl"]))
            desc.g = spec["E"] * max(geo.C, 1)
        else:
            raise ValueError(f"encode job {k}: G or E is required")
        return desc

    def prepare(self, z_max, low_end):
        """Lay out the rings and every job's payload and output run above the decode regions."""
        num = len(self.specs)
        self.desc_size = int(self.config.get("enc_desc_size", 0)) or num + 1
        self.cmpl_size = int(self.config.get("enc_cmpl_size", 0)) or num + 1
        self.desc_base = int(self.config.get("enc_desc_base", ENC_BASE))
        if self.desc_base < low_end:
            raise ValueError(f"{self.name}: the encode rings overlap the decode regions below {low_end:#x}")
        desc_end = self.desc_base + DESC_BYTES * self.desc_size
        self.cmpl_base = int(self.config.get("enc_cmpl_base", _align(desc_end) + PAGE))
        cmpl_end = self.cmpl_base + CMPL_BYTES * self.cmpl_size
        if self.desc_base % DESC_BYTES or self.cmpl_base % CMPL_BYTES:
            raise ValueError(f"{self.name}: encode ring bases must be aligned to their entry sizes")
        if self.cmpl_base < desc_end and self.desc_base < cmpl_end:
            raise ValueError(f"{self.name}: the encode descriptor and completion rings overlap")
        self.refill = num >= self.desc_size
        if self.refill and self.reset:
            raise ValueError(f"{self.name}: an encode soft-reset case needs a ring larger than its jobs")

        addr = _align(max(desc_end, cmpl_end)) + PAGE
        for k, spec in enumerate(self.specs):
            desc = self._nominal(k, spec)
            desc.tb_addr = int(spec.get("tb_addr", addr + int(spec["tb_offset"])))
            addr = _align(desc.tb_addr + min(desc.tbs // 8, REGION_CAP) + BEAT) + PAGE
            desc.out_addr = int(spec.get("out_addr", addr + int(spec["out_offset"])))
            addr = _align(desc.out_addr + min(-(-desc.g // 8), REGION_CAP) + BEAT) + PAGE

            # Set illegal fields after the layout
            for key, value in (spec.get("raw") or {}).items():
                if not hasattr(desc, key):
                    raise ValueError(f"encode job {k}: raw field {key} is not a descriptor field")
                setattr(desc, key, value)
            for key, value in (spec.get("raw_add") or {}).items():
                setattr(desc, key, getattr(desc, key) + value)
            packed = self._packed(k, spec, desc)
            desc = EncDescriptor.unpack(packed)
            p = derive_encode(desc, z_max)
            job = EncJob(k, spec, desc, p)

            # Draw the payload
            if p.legal:
                rng = np.random.default_rng([int(spec.get("seed", self.seed * 1000 + 500 + k)), 17])
                kind = spec["payload"]
                if kind == "random":
                    job.payload = rng.integers(0, 256, p.A // 8, dtype=np.uint8)
                elif kind in ("zeros", "ones"):
                    job.payload = np.full(p.A // 8, 0 if kind == "zeros" else 0xFF, dtype=np.uint8)
                else:
                    raise ValueError(f"encode job {k}: payload must be random, zeros or ones")
            self.jobs.append(job)
        self.top = addr
        self._check_phases()

    @staticmethod
    def _raw_bytes(k, spec):
        raw = {int(offset): int(value) for offset, value in (spec.get("raw_bytes") or {}).items()}
        for offset, value in raw.items():
            if not 0 <= offset < DESC_BYTES or not 0 <= value <= 0xFF:
                raise ValueError(f"encode job {k}: raw_bytes {offset}: {value} is not a descriptor byte")
        return raw

    def _packed(self, k, spec, desc=None):
        packed = bytearray((desc or self.jobs[k].desc).pack())
        for offset, value in self._raw_bytes(k, spec).items():
            packed[offset] = value
        return bytes(packed)

    def _check_phases(self):
        for job in self.jobs:
            spec = job.spec
            for kind in spec.get("inject") or {}:
                if kind not in INJECT_BUS:
                    raise ValueError(f"encode job {job.index}: unknown inject kind {kind}")
            if (spec.get("inject") or spec.get("desc_read_err")) and self.reset:
                raise ValueError(f"encode job {job.index}: errors are not injected in an encode soft-reset case")

    def loopback_bits(self, k):
        """G bits that encode job k sends, for a decode job fed with them."""
        job = self.jobs[k]
        if not job.params.legal or job.spec.get("inject") or job.spec.get("desc_read_err"):
            raise ValueError(f"encode job {k} cannot feed a loopback: it is illegal or has injected errors")
        return encode_tb(payload_bits(job.payload, job.params.A), job.params, job.desc.qm)[3]

    # Model run
    def run(self, host, log):
        """Every fetch of the case in order; host collects the expected memory."""
        self.host = host
        self.log = log
        self.init = self._init_memory()
        self.model = Encoder(int(self.config["z_max"]))
        self.regs = EncRegisters(desc_size=self.desc_size, cmpl_size=self.cmpl_size)
        self.injects = []
        self.fetches = []
        self.checked = {}
        self.halted = False
        self.perf_known = True
        self.reset_lines = []
        self.completions = 0

        if self.reset:
            self._run_soft_reset()
        else:
            for ring, job in enumerate(self.jobs):
                if job.spec.get("desc_read_err"):
                    self.injects.append(("enc_desc_rresp_err", ring + 1))
                    self.regs.halt()
                    self.halted = True
                    log.append(f"encode job {job.index}: descriptor read {ring + 1} answered with an error, "
                               "the encode ring halts")
                    for rest in self.jobs[ring:]:
                        log.append(f"encode job {rest.index} tag {rest.desc.tag:#06x}: never fetched")
                    break
                self._complete(job, ring)

    def _init_memory(self):
        """Descriptors, payloads with random bytes after them, and filled output regions."""
        mem = ByteMemory()
        if not self.refill:
            for ring, job in enumerate(self.jobs):
                mem.write(self._desc_addr(ring), self._packed(job.index, job.spec))
        for job in self.jobs:
            d, p = job.desc, job.params
            if job.payload is not None:
                rng = np.random.default_rng([self.seed, 23, job.index])
                tail = _align(len(job.payload), BEAT) - len(job.payload)
                mem.write(d.tb_addr, np.concatenate([job.payload, rng.integers(0, 256, tail, dtype=np.uint8)]))
            if p.legal:
                mem.write(d.out_addr, np.full(run_beats(p.G) * BEAT, FILL, dtype=np.uint8))
            elif d.g:
                # Fill a few beats where an illegal job would write, to show that it does not
                start = d.out_addr & ~(BEAT - 1)
                mem.write(start, np.full(min(run_beats(d.g), 4) * BEAT, FILL, dtype=np.uint8))
        return mem

    def _desc_addr(self, ring):
        return self.desc_base + DESC_BYTES * (ring % self.desc_size)

    def _cmpl_addr(self, ring):
        return self.cmpl_base + CMPL_BYTES * (ring % self.cmpl_size)

    def _place_injects(self, job):
        for kind, numbers in (job.spec.get("inject") or {}).items():
            numbers = numbers if isinstance(numbers, list) else [numbers]
            bus = getattr(self.model, INJECT_BUS[kind])
            own = self._own_bursts(job)[kind]
            for n in numbers:
                n = int(n)
                if n < 0:
                    n = own + 1 + n
                if not 1 <= n <= own:
                    raise ValueError(f"encode job {job.index}: no burst {n} of {kind} among its {own}")
                if kind.endswith("rresp_err"):
                    index = bus.reads + n
                    bus.read_errors.add(index)
                else:
                    index = bus.writes + n
                    bus.write_errors.add(index)
                self.injects.append((kind, index))
                self.log.append(f"encode job {job.index}: {kind} on its burst {n}, burst {index} of its ID")

    def _own_bursts(self, job):
        trial = Encoder(self.model.z_max).run(job.desc, self.init, 0)
        return {"payload_rresp_err": len(trial.payload_bursts), "enc_out_bresp_err": len(trial.out_bursts),
                "enc_cmpl_bresp_err": 1}

    def _complete(self, job, ring, label=""):
        """Fetch, encode and complete one job; its output and entry go into the expected memory."""
        self._place_injects(job)
        self.regs.fetch()
        outcome = self.model.run(job.desc, self.init, self._cmpl_addr(ring))
        self._check_py3gpp(job, outcome)
        self._expect_run(job, outcome)
        cmpl = self._cmpl_addr(ring)
        if outcome.cmpl_write_err:
            self.host.undefine(cmpl, CMPL_BYTES)
        else:
            self.host.write(cmpl, np.frombuffer(outcome.completion, dtype=np.uint8))
        self.regs.blocks_encoded(outcome.blocks)
        self.regs.complete(outcome)
        self.completions += 1
        self.fetches.append((job, ring % self.desc_size, DONE if outcome.blocks else ILLEGAL))
        self._log(job, outcome, label)
        return outcome

    def _check_py3gpp(self, job, outcome):
        """The job's G bits against py3gpp, before any vector is written."""
        if outcome.desc_err:
            return
        d, p = job.desc, job.params
        key = (job.index, outcome.payload.tobytes())
        if key not in self.checked:
            ref = reference_bits(payload_bits(outcome.payload, p.A), p.bg, p.G, d.qm, d.nl, d.rv, p.Ncb)
            if not np.array_equal(ref, outcome.bits):
                first = int(np.nonzero(ref != outcome.bits)[0][0]) if len(ref) == len(outcome.bits) else -1
                raise AssertionError(f"encode job {job.index}: G bits differ from py3gpp (first at bit {first})")
            self.checked[key] = True
            self.log.append(f"encode job {job.index}: {p.G} bits checked against py3gpp")

    def _expect_run(self, job, outcome):
        d = job.desc
        if outcome.desc_err:
            return
        self.host.write(d.out_addr, outcome.out_bytes)

        # Keep the fill past the last strobe and in failed bursts
        G = job.params.G
        end = d.out_addr + -(-G // 8)
        self.host.write(end, np.full(d.out_addr + run_beats(G) * BEAT - end, FILL, dtype=np.uint8))
        for addr, beats, err in outcome.out_bursts:
            if err:
                self.host.write(addr, np.full(beats * BEAT, FILL, dtype=np.uint8))

    def _log(self, job, outcome, label=""):
        d, p = job.desc, job.params
        label = f" ({label})" if label else ""
        if outcome.desc_err:
            self.log.append(f"encode job {job.index} tag {d.tag:#06x}{label}: descriptor error {p.errors}")
            return
        self.log.append(
            f"encode job {job.index} tag {d.tag:#06x}{label}: bg{p.bg} A {p.A} C {p.C} K' {p.Kp} Zc {p.zc} "
            f"iLS {p.ils} F {p.F} Ncb {p.Ncb} k0 {p.k0} E {p.e_lo}/{p.e_hi} qm {d.qm} nl {d.nl} rv {d.rv} "
            f"G {p.G} flags {outcome.flags:#04x} bursts in/out {len(outcome.payload_bursts)}/"
            f"{len(outcome.out_bursts)}")

    def _run_soft_reset(self):
        """Every job posted at once; the reset cuts job j, then every job is posted again from entry 0."""
        cfg = self.reset
        kind = cfg.get("at")
        if kind not in RESET_KINDS:
            raise ValueError(f"enc_soft_reset at must be one of {sorted(RESET_KINDS)}")
        if not int(cfg.get("resubmit", 1)):
            raise ValueError("an encode soft-reset case posts its jobs again afterwards (resubmit 1)")
        if not all(job.params.legal for job in self.jobs):
            raise ValueError("an encode soft-reset case takes legal descriptors only, so its counters are known")
        j = int(cfg.get("job", len(self.jobs) - 1))
        if not 0 <= j < len(self.jobs):
            raise ValueError(f"enc_soft_reset job {j} is not an encode job")
        target = self.jobs[j]

        # Number bursts up to the cut job
        for ring, job in enumerate(self.jobs[:j]):
            self.model.run(job.desc, self.init, self._cmpl_addr(ring))
        trial = Encoder(self.model.z_max)
        for name in INJECT_BUS.values():
            source, copy = getattr(self.model, name), getattr(trial, name)
            copy.reads, copy.writes = source.reads, source.writes
        outcome = trial.run(target.desc, self.init, self._cmpl_addr(j))
        burst = int(cfg.get("burst", 1))
        if kind == "payload":
            own = len(outcome.payload_bursts)
            burst = own + 1 + burst if burst < 0 else burst
            if not 1 <= burst <= own:
                raise ValueError(f"payload burst {burst} is not one of the job's {own}")
            index = self.model.payload_bus.reads + burst
            place = f"its payload read {burst} of {own}"
        elif kind == "output":
            own = len(outcome.out_bursts)
            burst = own + burst if burst < 0 else burst
            if not 1 <= burst < own:
                raise ValueError(f"output burst {burst} must leave a later burst of the {own} unissued")
            index = self.model.out_bus.writes + burst
            place = f"its output write {burst} of {own}"
        else:
            index = self.model.cmpl_bus.writes + 1
            place = "its completion write"
        self.model.run(target.desc, self.init, self._cmpl_addr(j))
        self.reset_lines.append(f"{RESET_KINDS[kind]} {index}")
        delay = int(cfg.get("delay", 0))
        if delay:
            self.reset_lines.append(f"enc_soft_reset_delay {delay}")
            place += f" plus {delay} cycles"
        self.reset_lines.append("enc_resubmit 1")

        # Which of the earlier jobs complete before the reset depends on timing
        self.perf_known = False
        for ring, job in enumerate(self.jobs[:j + 1]):
            self.fetches.append((job, ring % self.desc_size, CUT))
        self.log.append(f"encode job {j} tag {target.desc.tag:#06x}: encode soft reset at {place}; the jobs "
                        "before it may or may not have completed")

        # Post every job again from entry 0
        for ring, job in enumerate(self.jobs):
            self._complete(job, ring, "posted again after the encode soft reset")

    # Files
    def config_lines(self):
        cfg = self.config
        lines = [
            f"enc_num_jobs {len(self.jobs)}",
            f"enc_desc_base {self.desc_base:#x}",
            f"enc_desc_size {self.desc_size}",
            f"enc_cmpl_base {self.cmpl_base:#x}",
            f"enc_cmpl_size {self.cmpl_size}",
            f"enc_expect_completions {self.completions}",
            f"enc_serial {self.serial}",
            f"enc_irq {self.irq}",
        ]
        for key in ("enc_doorbell_delay", "enc_cmpl_hold_cycles", "enc_perf_target"):
            if cfg.get(key) is not None:
                lines.append(f"{key} {int(cfg[key])}")
        for key in ("enc_perf", "dec_perf_with_enc", "srst_other_busy"):
            if cfg.get(key):
                lines.append(f"{key} 1")
        if self.refill:
            lines.append("enc_desc_refill 1")
        for kind, index in self.injects:
            lines.append(f"inject {kind} {index}")
        lines += self.reset_lines
        return lines

    def irq_bits(self):
        """IRQ_ENABLE bits of the encode causes, set when the case waits for the interrupt."""
        return (1 << regs.IRQ_ENC_CMPL | 1 << regs.IRQ_ENC_RING_HALT | 1 << regs.IRQ_ENC_CMPL_WRITE_ERR) if self.irq else 0

    def status(self):
        """(value, mask) of the encode bits of STATUS at the end of the case."""
        value = int(self.regs.ring_halted) << regs.STATUS_ENC_RING_HALTED
        value |= int(self.regs.cmpl_write_err) << regs.STATUS_ENC_CMPL_WRITE_ERR
        mask = 0xF << regs.STATUS_ENC_BUSY
        return value, mask

    def irq_status(self):
        """(value, mask) of the encode causes; in interrupt mode a cause that was set may be cleared."""
        halt, write_err = self.regs.irq_ring_halt, self.regs.irq_cmpl_write_err
        value = int(halt) << regs.IRQ_ENC_RING_HALT | int(write_err) << regs.IRQ_ENC_CMPL_WRITE_ERR
        mask = 1 << regs.IRQ_ENC_RING_HALT | 1 << regs.IRQ_ENC_CMPL_WRITE_ERR
        if self.irq:
            mask = 0 if halt or write_err else mask
        return value & mask, mask

    def register_lines(self):
        r = self.regs
        full = 0xFFFFFFFF
        return [
            (regs.ENC_CONTROL, 1 << regs.ENC_CONTROL_ENABLE, 0x3),
            (regs.ENC_DESC_CONS, r.desc_cons, full),
            (regs.ENC_CMPL_PROD, r.cmpl_prod, full),
            (regs.ENC_ERR_DESC, r.err_desc, full),
            (regs.ENC_ERR_READ, r.err_read, full),
            (regs.ENC_ERR_WRITE, r.err_write, full),
            (regs.ENC_PERF_BLOCKS, r.perf_blocks if self.perf_known else 0, full if self.perf_known else 0),
        ]

    def job_lines(self):
        """One line per fetched encode descriptor: where its run may be written and how."""
        lines = []
        for k, (job, entry, state) in enumerate(self.fetches):
            d = job.desc
            beats, last = (run_beats(d.g), last_beat_bytes(d.g)) if state != ILLEGAL else (0, 0)
            lines.append(f"enc {k:x} {entry:x} {d.tag:x} {d.tb_addr:x} {d.tbs:x} {d.out_addr:x} {d.g:x} "
                         f"{beats:x} {last:x} {state:x}")
        return lines

    def write_files(self, out):
        (out / "expect_enc_jobs.txt").write_text("\n".join(self.job_lines()) + "\n")
        if self.refill:
            with open(out / "enc_descriptors.hex", "w") as f:
                for ring, job in enumerate(self.jobs):
                    data = np.frombuffer(self._packed(job.index, job.spec), dtype=np.uint8)
                    f.write(f"{self._desc_addr(ring):016x} {beat_hex(data)}\n")

    def cycles(self, host_lat):
        """Watchdog share of the encode jobs, before the case's margin."""
        total = 2000 + int(self.config.get("enc_doorbell_delay", 0)) + int(self.config.get("enc_cmpl_hold_cycles", 0))
        for job in self.jobs:
            p = job.params
            total += 8 * host_lat + (2000 if self.serial else 200)
            if p.legal:
                total += p.C * 600 + 3 * (run_beats(p.A) + run_beats(p.G))
        if self.reset:
            total *= 2
        return total

    def llrs(self, k):
        """Saturated LLRs of encode job k's bits: +127 for 0, -127 for 1."""
        return np.where(self.loopback_bits(k) == 1, -LLR_SAT, LLR_SAT).astype(np.int64)

