"""lmt_dl top level at CORES = 1: the release-1.0 datapath under a subset of the two-core cases."""

import pytest

import cocotb

import build
import test_dl_probe
from core_trace import print_report, top_cores
from dl_env import DlEnv
from regs import REGS
from top_env import VERSION, expect_read

TOP = "lmt_dl"
BUILD = "tb_dl_one_core"
MODULE = __name__.rsplit(".", 1)[-1]
PARAMETERS = {"CORES": 1}

CAPS_ONE_CORE = REGS.LMT_CAPS_DL_ONE_CORE


@cocotb.test()
async def caps_one_core(dut):
    """CAPS counts one decoder core, and the build has exactly one core instance."""
    env = DlEnv(dut, seed=80)
    await env.start(reader=False)
    assert len(top_cores(dut)) == 1, f"{len(top_cores(dut))} core instances in a CORES = 1 build"
    await expect_read(env, REGS.LMT_CAPS, CAPS_ONE_CORE, what="CAPS at CORES = 1")
    await expect_read(env, REGS.LMT_VERSION, VERSION, what="VERSION at CORES = 1")
    env.check()


# cases of the two-core modules that run here too, each with the module it comes from
CASES = {
    "caps_one_core": MODULE,
    "smoke": "test_dl_search",
    "perf_search_mix_target": "test_dl_search",
    "drop_with_decisions_queued": "test_dl_drop",
    "drop_with_full_result_queue": "test_dl_drop",
    "reset_mid_search_list_size_8": "test_dl_control",
    "reset_in_busy_states": "test_dl_cover",
    "first_register_transfer_after_reset": "test_dl_probe",
    "low_address_bits_and_prot": "test_dl_probe",
    "interrupt_mask_and_record_visibility": "test_dl_probe",
    "summary_cycles_exclude_queue_wait": "test_dl_probe",
    "first_candidate_never_reuses": "test_dl_probe",
    "timeout_pauses_for_packets": "test_dl_probe",
    "missing_closed_behind_decoding_search": "test_dl_probe",
    "summary_cycles_exact": "test_dl_probe",
    "invalid_header_search_cycles": "test_dl_probe",
    "invalid_candidate_search_cycles": "test_dl_probe",
    "span_error_search_cycles": "test_dl_probe",
    "no_decode_behind_search_cycles": "test_dl_probe",
    "slow_packet_search_cycles": "test_dl_probe",
    "invalid_header_waits_and_closes": "test_dl_probe",
    "invalid_header_other_ends": "test_dl_probe",
    "behind_closed_search_cycles": "test_dl_probe",
    "decoding_search_cycles": "test_dl_probe",
    "result_queue_full_search_cycles": "test_dl_probe",
    "waiting_hit_search_cycles": "test_dl_probe",
}
PERF = {"perf_search_mix_target"}

# failing cases stay in the suite, each with its reason
XFAIL = {case: reason for case, reason in test_dl_probe.XFAIL.items() if CASES.get(case) == "test_dl_probe"}


def case_marks(case):
    marks = [pytest.mark.perf] if case in PERF else []
    if case in XFAIL:
        marks.append(pytest.mark.xfail(strict=True, reason=XFAIL[case]))
    return marks


@pytest.mark.parametrize("case", [pytest.param(case, marks=case_marks(case)) for case in CASES])
def test_dl_one_core(top_runner, case):
    report = build.build_dir(BUILD) / f"{case}.txt"
    report.unlink(missing_ok=True)
    try:
        build.run(top_runner, TOP, BUILD, CASES[case], case, owner=MODULE)
    finally:
        print_report(BUILD, case)
    if report.is_file():
        print(report.read_text())
