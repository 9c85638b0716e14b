"""The requirements' compression target job, shared by tb_compress_throughput (huff=dynamic,
the mode of the 27 B/cycle target) and tb_compress_throughput_fixed (huff=fixed, printed).

512 KiB of the text-and-binary mix, level fast, prime 8K, lanes 4 (two lanes on bring-up),
200-cycle read and write latency, no backpressure, measured from the doorbell (the accept of
the QTAIL write on AXI4-Lite) to the record's last W beat, in input bytes per core cycle.
Printed with it: the model's segments (count, and start, length and prime of each: the split is
the model's, not the design's), and from the lanes' inputs at the top level (``FeedWatch``) the
cycle each segment's last byte entered its match lane (counted from the doorbell) and the cycles
from the job's last such beat, the end of its last search, to the record; and the bytes read
from the job's source (host memory's read bursts, clipped to the source) against the segment
unit page's rule ("Prime forwarding": ``N`` plus the prime parts that are not forwarded), with
the forwarded bytes the rule gives and the bytes read more than once. For
information the compression ratio of the output is printed beside Python's zlib at levels 1
and 6 on the same bytes (raw Deflate, 32 KiB window). The record is checked against the model
and the output byte for byte and by zlib.
"""

import zlib

import casegen
from ampenv.dvq_queues import now_ps
from ampmodel.codes import Fmt, Level, Status
from compress_feed_watch import FeedWatch
from compress_fwd import edge_slack, expected_reads, forwarded, source_reads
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
    watch = FeedWatch(test.env.dut, cfg.num_clanes)
    await d.enable()
    qs = await d.setup_queue(0, 2, msi=False)
    data = casegen.text_binary(DATA_SEED, JOB_BYTES)
    c = jobs.compress(qs, data, Fmt.RAW, Level.FAST, huff=huff, lanes=4, prime=8192,
                      name=f"throughput/{huff.name}")
    t_post = now_ps()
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
    t_bell = test.reg.accept_ps(e.doorbell)
    line = (f"512 KiB mix, fast, prime 8K, lanes 4 ({len(segs)} segments), huff={mode}, "
            f"{LATENCY}-cycle memory: doorbell to record {cycles:.0f} cycles = {rate:.2f} input "
            f"B/cycle; output {size} bytes")
    test.log.info("%s", line)
    print(f"[{cfg.name}] {line}", flush=True)
    line = (f"model split, huff={mode}: {len(segs)} segments (start, length, prime): "
            + ", ".join(f"({s[0]}, {s[1]}, {s[2]})" for s in segs))
    test.log.info("%s", line)
    print(f"[{cfg.name}] {line}", flush=True)
    fed = {f.seg_start: f for f in watch.since(t_bell)}
    ends = []
    parts = []
    for k, (start, length, _) in enumerate(segs):
        f = fed.get(start)
        if f is None or f.t_last is None:
            parts.append(f"segment {k} not seen ending on a lane")
            continue
        ends.append(f.t_last)
        parts.append(f"segment {k} on lane {f.lane} from "
                     f"{test.clocks.core_cycles(f.t_cmd - t_bell):.0f} to "
                     f"{test.clocks.core_cycles(f.t_last - t_bell):.0f}")
    tail = (f"{test.clocks.core_cycles(e.t_record_ps - max(ends)):.0f}"
            if len(ends) == len(segs) else "unknown")
    line = (f"lane inputs, huff={mode} (cycles after the doorbell): " + "; ".join(parts)
            + f"; last search input to record {tail} cycles")
    test.log.info("%s", line)
    print(f"[{cfg.name}] {line}", flush=True)
    got, again = source_reads(test.mem, c.src, c.src + JOB_BYTES, t_post)
    want = expected_reads(JOB_BYTES, segs)
    line = (f"source reads, huff={mode}: {got} bytes read, {again} of them read more than "
            f"once; the forwarding rule gives {want} ({forwarded(segs)} prime bytes forwarded, "
            f"{want - JOB_BYTES} re-read; one AXI beat per read-range end allowed: "
            f"{edge_slack(segs, cfg.axi_data_bytes)})")
    test.log.info("%s", line)
    print(f"[{cfg.name}] {line}", flush=True)
    z = {lvl: len(zlib.compress(data, lvl, wbits=-15)) for lvl in (1, 6)}
    line = (f"compression ratio on the 512 KiB mix, huff={mode}: {JOB_BYTES / size:.3f}; zlib "
            f"level 1 {JOB_BYTES / z[1]:.3f}, level 6 {JOB_BYTES / z[6]:.3f} (information)")
    test.log.info("%s", line)
    print(f"[{cfg.name}] {line}", flush=True)
    if cfg.name == "server" and target is not None:
        assert rate >= target, f"huff={mode}: {rate:.2f} input B/cycle, target {target}"
    assert len(ends) == len(segs), (f"huff={mode}: {len(segs) - len(ends)} of the model's "
                                    f"segments not seen ending on a lane input: {parts}")
