# Page decoder reset tests

import os
from pathlib import Path

import cocotb
import cocotb_tools.runner
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

REPOSITORY = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
MAX_HEAD_DIM = 64
RESET_CYCLES = 6
SETTLE_CYCLES = 4

INPUTS = (
    "ctx_valid",
    "ctx_kill",
    "ctx_job",
    "ctx_start",
    "ctx_end",
    "ctx_qpos0",
    "ctx_new_rows",
    "ctx_head_dim",
    "ctx_page",
    "ctx_fp8",
    "beat_valid",
    "beat_data",
    "beat_ctx",
    "beat_format",
    "beat_block",
    "beat_token_lo",
    "beat_token_hi",
    "beat_lines",
    "beat_sop",
    "beat_eop",
    "beat_job_end",
    "fwd_ready",
    "fwd_wr_enable",
    "fwd_wr_ctx",
    "fwd_wr_row",
    "fwd_wr_slice",
    "fwd_wr_data",
    "elem_ready",
)
HANDSHAKES = ("beat_ready", "elem_valid", "ev_valid", "fwd_rd_enable")

# Keep C++ compiles to two jobs because the machine is shared
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2


def rtl_root():
    return Path(os.environ.get("SK_RTL_ROOT", REPOSITORY / "rtl")).resolve()


def build_root():
    return Path(os.environ.get("SK_BUILD_DIR", REPOSITORY / "build" / "sim")).resolve()


def listed_sources(rtl, *lists):
    """Expand file lists in order. Unit lists name files from the repository root, the
    common lists from their own folder."""
    sources = []
    for name in lists:
        listing = rtl / name
        for entry in listing.read_text().split():
            path = Path(entry)
            sources.append(rtl.parent / path if path.parts[0] == "rtl" else listing.parent / path)
    return sources


def log(message):
    print(f"[decoder reset] {message}", flush=True)


def active_handshakes(dut):
    return [name for name in HANDSHAKES if int(getattr(dut, name).value)]


@cocotb.test()
async def no_transfer_in_reset(dut):
    """A beat offered and every output accepted through reset: no port moves data until reset ends."""
    for name in INPUTS:
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    Clock(dut.clk, 10, unit="ns").start(start_high=False)
    await RisingEdge(dut.clk)

    # Offer a whole one-beat plane and take every output
    dut.beat_valid.value = 1
    dut.beat_data.value = (1 << 512) - 1
    dut.beat_sop.value = 1
    dut.beat_eop.value = 1
    dut.beat_job_end.value = 1
    dut.elem_ready.value = 1
    dut.fwd_ready.value = 0b11
    for cycle in range(RESET_CYCLES):
        await FallingEdge(dut.clk)
        active = active_handshakes(dut)
        assert not active, f"reset cycle {cycle}: {', '.join(active)} high while rst_n is low"
    log(f"{', '.join(HANDSHAKES)} stayed low for {RESET_CYCLES} reset cycles with a beat offered")

    # Withdraw the beat and leave reset, after which the empty buffer offers space
    dut.beat_valid.value = 0
    dut.rst_n.value = 1
    for cycle in range(SETTLE_CYCLES):
        await FallingEdge(dut.clk)
        assert not int(dut.elem_valid.value), f"element beat {cycle} cycles after reset with no input"
        assert not int(dut.ev_valid.value), f"event {cycle} cycles after reset with no input"
    assert int(dut.beat_ready.value) == 1, f"beat_ready still low {SETTLE_CYCLES} cycles after reset"
    log("beat_ready rose after reset with no spurious output")


def test_page_decoder_reset():
    rtl = rtl_root()
    build_dir = build_root() / "decoder" / f"reset_d{MAX_HEAD_DIM}"
    sources = [rtl / "sk_pkg.sv"] + sorted((rtl / "if").glob("*.sv"))
    sources += listed_sources(
        rtl,
        "common/common.f",
        "ram/ram.f",
        "ram/sim/sim.f",
        "arith/arith.f",
        "decoder/decoder.f",
        "decoder/codec.f",
        "checkers/sk_common_chk.f",
        "checkers/sk_dec_chk.f",
    )
    sources.append(HERE / "sk_page_decoder_tb.sv")
    runner = cocotb_tools.runner.get_runner("verilator")
    runner.build(
        sources=sources,
        hdl_toplevel="sk_page_decoder_tb",
        parameters={"MAX_HEAD_DIM": MAX_HEAD_DIM},
        build_dir=build_dir,
        build_args=[
            "--assert",
            "--x-assign",
            "unique",
            "--x-initial",
            "unique",
            # The record field named queue clashes only with a C++ word, Verilator renames it
            "-Wno-SYMRSVDWORD",
            str(REPOSITORY / "scripts" / "lint_waivers.vlt"),
        ],
    )
    runner.test(
        test_module="test_page_decoder_reset",
        hdl_toplevel="sk_page_decoder_tb",
        hdl_toplevel_lang="verilog",
        seed=7,
        build_dir=build_dir,
        test_dir=build_dir,
        test_args=["+verilator+rand+reset+2", "+verilator+seed+7"],
    )
