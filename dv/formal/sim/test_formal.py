import cocotb
from cocotb.triggers import Timer

CLOCK_NS = 15.625
CYCLES = 400_000


@cocotb.test()
async def random_traffic(dut):
    """Random traffic under the concurrent assertions; every case must be reached."""
    await Timer(CYCLES * CLOCK_NS, unit="ns")
    reached = {
        "encoder starts": dut.enc_starts.value.to_unsigned(),
        "encoder fail-safe trips": dut.enc_trips.value.to_unsigned(),
        "encoder aborts": dut.enc_aborts.value.to_unsigned(),
        "encoder starts right after a hold": dut.enc_held.value.to_unsigned(),
        "encoder starts at the end of the target frame": dut.enc_tick_starts.value.to_unsigned(),
        "aperiodic pushes": dut.aper_pushes.value.to_unsigned(),
        "aperiodic pushes held by a full queue": dut.aper_full.value.to_unsigned(),
        "aperiodic flushed heads": dut.aper_skips.value.to_unsigned(),
        "aperiodic heads returned": dut.aper_returns.value.to_unsigned(),
        "aperiodic pops at the ring end": dut.aper_wraps.value.to_unsigned(),
        "arbiter host waits": dut.arb_host_waits.value.to_unsigned(),
        "arbiter reads of a fully written row": dut.arb_tracked_reads.value.to_unsigned(),
        "retry end reports": dut.retry_ends.value.to_unsigned(),
        "retry last permitted attempts": dut.retry_last.value.to_unsigned(),
        "retry requeued withdrawals": dut.retry_requeues.value.to_unsigned(),
        "retry aborted attempts": dut.retry_aborts.value.to_unsigned(),
        "log entries": dut.log_entries.value.to_unsigned(),
        "log entries dropped by a full ring": dut.log_drops.value.to_unsigned(),
        "log write index wraps": dut.log_wraps.value.to_unsigned(),
        "log restarts during an entry": dut.log_restarts.value.to_unsigned(),
        "buffer manager messages": dut.buf_messages.value.to_unsigned(),
        "buffer flips at a commit": dut.buf_commit_flips.value.to_unsigned(),
        "buffer flips at an unlock": dut.buf_lock_flips.value.to_unsigned(),
        "buffer transmit swaps": dut.buf_swaps.value.to_unsigned(),
        "lock writes behind a decided commit": dut.buf_lock_waits.value.to_unsigned(),
        "message engine end records": dut.msg_records.value.to_unsigned(),
        "message engine replies": dut.msg_replies.value.to_unsigned(),
        "transmissions stopped by a superseding command": dut.msg_stops.value.to_unsigned(),
        "broadcast receives dropped for their sender": dut.msg_drops.value.to_unsigned(),
        "ends on a shut-down bus": dut.msg_shutdown_ends.value.to_unsigned(),
    }
    for name, count in reached.items():
        dut._log.info("%s: %d", name, count)
    missing = [name for name, count in reached.items() if count == 0]
    assert not missing, f"not reached: {', '.join(missing)}"
