"""The requirements' compression target job, shared by tb_compress_throughput (huff=dynamic,
the mode of the 27 B/cycle target) and tb_compress_throughput_fixed (huff=fixed, printed).

512 KiB of the text-and-binary mix, level fast, prime 8K, lanes 4 (two lanes on bring-up),
200-cycle read and write latency, no backpressure, measured from the doorbell (the accept of
the QTAIL write on AXI4-Lite) to the record's last W beat, in input bytes per core cycle. For
information the compression ratio of the output is printed beside Python's zlib at levels 1
and 6 on the same bytes (raw Deflate, 32 KiB window). The record is checked against the model
and the output byte for byte and by zlib.
"""

import zlib

import casegen
from ampmodel.codes import Fmt, Level, Status
from compress_jobs import JobFactory

JOB_BYTES = 512 * 1024
DATA_SEED = 401  # both modules compress the same bytes
LATENCY = 200


def settings(seed: int) -> dict:
    return {"cycle_budget": 600_000, "seed": seed, "rd_latency": LATENCY,
            "wr_latency": LATENCY}


async def run(test, huff, target) -> None:
    """Runs the job with ``huff`` on ``test`` (an AmpBaseTest); asserts ``target`` input B/cycle
    on the server configuration when it is not None."""
    d = test.drv
    cfg = test.cfg
    jobs = JobFactory(test)
    await d.enable()
    qs = await d.setup_queue(0, 2, msi=False)
    data = casegen.text_binary(DATA_SEED, JOB_BYTES)
    c = jobs.compress(qs, data, Fmt.RAW, Level.FAST, huff=huff, lanes=4, prime=8192,
                      name=f"throughput/{huff.name}")
    await jobs.post(qs, [c])
    await d.wait_idle([qs], timeout_cycles=400_000)
    jobs.check_all([c])
    e = c.entry
    assert e.record.status == Status.OK, f"{c.name}: {e.record.status}"
    cycles = test.clocks.core_cycles(e.t_record_ps - test.reg.accept_ps(e.doorbell))
    rate = JOB_BYTES / cycles
    size = e.record.bytes_produced
    segs = e.expected.detail.segments
    mode = huff.name.lower()
    line = (f"512 KiB mix, fast, prime 8K, lanes 4 ({len(segs)} segments), huff={mode}, "
            f"{LATENCY}-cycle memory: doorbell to record {cycles:.0f} cycles = {rate:.2f} input "
            f"B/cycle; output {size} bytes")
    test.log.info("%s", line)
    print(f"[{cfg.name}] {line}", flush=True)
    z = {lvl: len(zlib.compress(data, lvl, wbits=-15)) for lvl in (1, 6)}
    line = (f"compression ratio on the 512 KiB mix, huff={mode}: {JOB_BYTES / size:.3f}; zlib "
            f"level 1 {JOB_BYTES / z[1]:.3f}, level 6 {JOB_BYTES / z[6]:.3f} (information)")
    test.log.info("%s", line)
    print(f"[{cfg.name}] {line}", flush=True)
    if cfg.name == "server" and target is not None:
        assert rate >= target, f"huff={mode}: {rate:.2f} input B/cycle, target {target}"
