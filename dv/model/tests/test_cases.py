# Every case definition must generate its vectors

from pathlib import Path

import pytest
import yaml

from ym_model.case import generate

CASES = sorted((Path(__file__).resolve().parents[2] / "tests" / "cases").glob("*.yaml"))
EXPECTED = {"config.txt", "host_init.hex", "harq_init.hex", "llr.hex", "expect_host.hex",
            "expect_harq.hex", "expect_regs.txt", "expect_jobs.txt"}


def test_cases_exist():
    assert len(CASES) >= 20


@pytest.mark.parametrize("path", CASES, ids=[p.stem for p in CASES])
def test_case_generates(path, tmp_path):
    case = yaml.safe_load(path.read_text())
    builder = generate(case, path.stem, tmp_path, report=lambda line: None)
    names = {p.name for p in tmp_path.iterdir()}
    assert EXPECTED <= names
    config = dict(line.split(" ", 1) for line in (tmp_path / "config.txt").read_text().splitlines())
    assert int(config["num_jobs"]) == len(builder.main)
    if int(config["serial"]):
        assert all((tmp_path / f"expect_harq_{k}.hex").exists() for k in range(len(builder.main)))
    if builder.after:
        assert int(config["jobs_after_reset"]) == len(builder.after)
        assert (tmp_path / "host_after_reset.hex").exists()
    assert (tmp_path / "sim_args").exists() == bool(case.get("sim_args"))
    for line in (tmp_path / "llr.hex").read_text().splitlines():
        tuser, tlast, data = line.split()
        assert len(data) == 128 and tlast in "01"
    for line in (tmp_path / "expect_host.hex").read_text().splitlines():
        addr, mask, data = line.split()
        assert int(addr, 16) % 64 == 0 and len(mask) == 16 and len(data) == 128


def _read_beats(path):
    beats = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        addr, data = int(fields[0], 16), bytes.fromhex(fields[-1])[::-1]
        mask = int(fields[1], 16) if len(fields) == 3 else (1 << 64) - 1
        beats[addr] = (mask, data)
    return beats


REPLAY = ["smoke_bg1", "fillers_short_last", "harq_retx_ndi", "tag_mismatch", "short_packet",
          "long_packet", "illegal_desc", "lbrm_rv3"]


@pytest.mark.parametrize("name", REPLAY)
def test_replay_from_files(name, tmp_path):
    """Run a fresh model from the written files alone and compare with the expectations."""
    import numpy as np

    from ym_model.descriptor import Descriptor
    from ym_model.memory import ByteMemory
    from ym_model.system import CMPL_BYTES, Subsystem

    path = CASES[[p.stem for p in CASES].index(name)]
    generate(yaml.safe_load(path.read_text()), name, tmp_path, report=lambda line: None)
    config = {k: int(v, 0) for k, v in
              (line.split(" ", 1) for line in (tmp_path / "config.txt").read_text().splitlines())
              if k != "inject"}
    ring = _read_beats(tmp_path / "host_init.hex")
    descs = [Descriptor.unpack(ring[config["desc_base"] + 64 * k][1]) for k in range(config["num_jobs"])]

    # Split the stream into packets
    packets, current = [], []
    for line in (tmp_path / "llr.hex").read_text().splitlines():
        tuser, tlast, data = line.split()
        current.append(np.frombuffer(bytes.fromhex(data)[::-1], dtype=np.int8).astype(np.int64))
        if tlast == "1":
            packets.append((int(tuser, 16), np.concatenate(current)))
            current = []

    # Match packets to descriptors by tag, dropping foreign ones
    harq = ByteMemory()
    for addr, (_, data) in _read_beats(tmp_path / "harq_init.hex").items():
        harq.write(addr, data)
    model = Subsystem(harq_mem=harq)
    host = ByteMemory()
    stream = iter(packets)
    for k, desc in enumerate(descs):
        tag, llrs = next(stream)
        while tag != desc.tag:
            tag, llrs = next(stream)
        job = model.run(desc, llrs)
        if not job.desc_err:
            host.write(desc.out_addr, np.frombuffer(job.out_bytes, dtype=np.uint8))
        host.write(config["cmpl_base"] + CMPL_BYTES * (k % config["cmpl_size"]), job.completion)

    for name_, mem in (("expect_host.hex", host), ("expect_harq.hex", harq)):
        for addr, (mask, data) in _read_beats(tmp_path / name_).items():
            got = mem.read(addr, 64).tobytes()
            for b in range(64):
                if mask >> b & 1:
                    assert got[b] == data[b], f"{name_} {addr:#x} byte {b}"
