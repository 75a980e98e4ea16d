"""The OTP model alone: burn window, sense timing and the error counters the fuse tests rely on."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

import fr_runner

ERRORS = ["err_repulse", "err_pulse_width", "err_both", "err_addr_change", "err_no_idle", "err_sense_width"]


def errors(dut):
    return {name: int(getattr(dut, name).value) for name in ERRORS}


async def pulse(dut, address, bit, width, move_at=None):
    await FallingEdge(dut.clk)
    dut.addr.value = address
    dut.bit_.value = bit
    await FallingEdge(dut.clk)
    dut.prog.value = 1
    for cycle in range(width):
        if cycle == move_at:
            dut.addr.value = address ^ 1
        await FallingEdge(dut.clk)
    dut.prog.value = 0
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)


async def sense(dut, address, width=2):
    await FallingEdge(dut.clk)
    dut.addr.value = address
    await FallingEdge(dut.clk)
    dut.sense.value = 1
    for _ in range(width):
        await FallingEdge(dut.clk)
    dut.sense.value = 0
    await FallingEdge(dut.clk)
    value = int(dut.rdata.value)
    await FallingEdge(dut.clk)
    return value


@cocotb.test()
async def test_burn_sense_errors(dut):
    dut.addr.value = 0
    dut.bit_.value = 0
    dut.prog.value = 0
    dut.sense.value = 0
    cocotb.start_soon(Clock(dut.clk, 1876, unit="ps").start())
    dut.verbose.value = 0
    await ClockCycles(dut.clk, 3)

    # burns inside the window only
    await pulse(dut, 5, 3, 10)
    await pulse(dut, 5, 4, 40)
    await pulse(dut, 5, 6, 9)
    await pulse(dut, 5, 7, 41)
    assert await sense(dut, 5) == (1 << 3) | (1 << 4)
    assert errors(dut)["err_pulse_width"] == 2

    # re-pulse of a burned bit
    await pulse(dut, 5, 3, 20)
    assert errors(dut)["err_repulse"] == 1

    # address moving during a pulse burns nothing
    await pulse(dut, 9, 0, 20, move_at=5)
    assert errors(dut)["err_addr_change"] == 1
    assert await sense(dut, 9) == 0 and await sense(dut, 8) == 0

    # a one-cycle sense and prog with sense
    await sense(dut, 5, width=1)
    assert errors(dut)["err_sense_width"] == 1
    await FallingEdge(dut.clk)
    dut.prog.value = 1
    dut.sense.value = 1
    await FallingEdge(dut.clk)
    dut.prog.value = 0
    dut.sense.value = 0
    await ClockCycles(dut.clk, 3)
    assert errors(dut)["err_both"] == 1

    # preload and a weak bit that reads 0
    dut.fuse[20].value = 0x8000_0001
    dut.weak_bits[20].value = 0x0000_0001
    assert await sense(dut, 20) == 0x8000_0000
    assert int(dut.burn_count.value) == 2


def test_otp_model():
    build_dir = fr_runner.build("mem/otp_model", "fr_otp_model", tb_models=False, bind_checkers=False,
                                extra_sources=["dv/models/fr_otp_model.sv"])
    fr_runner.run_checked(build_dir, "fr_otp_model", "test_mem_otp_model", seed=1)
