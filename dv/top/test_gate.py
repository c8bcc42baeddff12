# =============================================================================
# test_gate.py : short top-level test of the synthesized netlist
# =============================================================================

import cocotb
import numpy as np

import scenario
from test_top import DC_SHIFT_STRICT, check_stats, play, setup, start
from vzmodel.tx import Config
from vztop import split_symbols

# The netlist has no window bus to capture, so every check reads the two
# output streams and the statistics registers.


@cocotb.test()
async def gate_one_frame(dut):
    """One antenna, noiseless flat channel, N 256: after the lock frame, every
    data symbol of the next frame delivered with every decision right."""
    rng = np.random.default_rng(3)
    cfg = Config(n=256, l=64, b=16, d=12, bits=4, k=4)
    harness = await start(dut)
    report = scenario.Report(dut._log)
    stimulus = scenario.build([cfg] * 2, harness.num_ant, [0],
                              paths=scenario.flat_gains(rng, 1), seed=1)
    await setup(harness, cfg, 1, dc_shift=DC_SHIFT_STRICT)
    stats = await play(harness, stimulus)
    check_stats(report, stats)

    # Reports, one per window
    packets, tail = split_symbols(harness.reports())
    report.check(not tail.beats, f"{len(tail.beats)} report beats after the last TLAST")
    records = []
    for packet in packets:
        if report.check(len(packet.beats) == 3, f"report of {len(packet.beats)} beats"):
            records.append(scenario.decode_report(packet.beats))
    if not report.check(bool(records), "no report"):
        report.done()
    # The lock frame is tracked without demodulation, so the first
    # demodulated report opens transmitted frame 1.
    demodulated = [r for r in records if r["demod"]]
    if not report.check(bool(demodulated), "no demodulated report"):
        report.done()
    scenario.check_spreads(report, records)
    first = demodulated[0]
    report.check(first["sym"] == 0, "the first demodulated report is not of a preamble")
    base = first["frame"] - 1
    by_seq = {r["seq"]: r for r in records}
    codes = (cfg.n_code, cfg.l_code, cfg.b_code, cfg.d_code, cfg.m_code)
    for r in records:
        report.check((r["n_code"], r["l_code"], r["b_code"], r["d_code"], r["m_code"]) == codes,
                     f"seq {r['seq']}: configuration fields {r}")

    # Soft bits against the transmitted frame
    delivered, tail = split_symbols(harness.soft_bits())
    report.check(not tail.beats, f"{len(tail.beats)} soft-bit beats after the last TLAST")
    tx_by_key = {(s.frame, s.index): s for s in stimulus.symbols}
    wanted = [s.index for s in stimulus.frame_symbols(1) if s.index > 0]
    seen = []
    errors = zeros = total = 0
    for out in delivered:
        record = by_seq.get(out.seq)
        if not report.check(record is not None, f"seq {out.seq} delivered without a report"):
            continue
        frame = (record["frame"] - base) & 0xFFFF
        if frame >= len(stimulus.configs):
            # windows placed in the silence after the last frame
            continue
        sym = tx_by_key.get((frame, record["sym"]))
        if not report.check(sym is not None, f"seq {out.seq} names no transmitted symbol"):
            continue
        seen.append(sym.index)
        llr = np.array([scenario.llr_values(b.data, cfg.bits) for b in out.beats]).reshape(-1)
        if not report.check(llr.size == sym.bits.size,
                            f"seq {out.seq}: {llr.size} soft bits for {sym.bits.size}"):
            continue
        errors += np.count_nonzero(((llr < 0) & (sym.bits == 0)) | ((llr > 0) & (sym.bits == 1)))
        zeros += np.count_nonzero(llr == 0)
        total += llr.size
    report.note(f"{len(delivered)} symbols, {total} soft bits, {errors} wrong signs, {zeros} zero")
    report.check(seen == wanted, f"symbols {seen} delivered, {wanted} expected")
    report.check(total > 0 and errors == 0 and zeros == 0,
                 f"{errors} wrong and {zeros} zero of {total} soft bits")
    report.done()
