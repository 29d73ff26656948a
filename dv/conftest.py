import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parent
for folder in (str(DV / "model"), str(DV / "tb")):
    if folder not in sys.path:
        sys.path.insert(0, folder)

# Simulation seconds of the longest cases on one loaded core, builds left out.
# Any case not listed counts as short.
DURATIONS = {
    "unit/core/test_core.py::test_core_decisions[1024]": 90,
    "unit/core/test_core.py::test_core_list[list_corners_l4-1024-bit]": 75,
    "unit/core/test_core.py::test_core_list[list_corners_l2-1024-bit]": 70,
    "unit/core/test_core.py::test_core_list[list_corners_l8-1024-bit]": 70,
    "unit/core/test_core.py::test_core_list[list_corners_l1-1024-bit]": 60,
    "unit/leaf/test_leaf_core.py::test_leaf_core_bit_leaves[1024]": 50,
    "unit/core/test_core.py::test_core_list[special_leaves_l1-1024-special]": 50,
    "unit/core/test_core.py::test_core_list[list_random_l8-1024-bit]": 48,
    "unit/core/test_core.py::test_core_decisions[512]": 45,
    "unit/core/test_core.py::test_core_sched_build_cut": 70,
    "unit/survivor_sel/test_survivor_sel.py::test_survivor_sel[exhaustive_small_lists]": 45,
    "tests/test_ul_jobs.py::test_ul_jobs[ilv_mixed_list_sizes]": 42,
    "tests/test_dl_search.py::test_dl_search[candidate_sweep]": 40,
    "unit/core/test_core.py::test_core_list[special_leaves_l1-512-special]": 40,
    "unit/core/test_core.py::test_core_list[list_corners_l8-512-bit]": 40,
    "unit/core/test_core.py::test_core_list[list_corners_l4-512-bit]": 38,
    "unit/core/test_core.py::test_core_perf[1024-bit]": 38,
    "tests/test_dl_search.py::test_dl_search[perf_search_mix_target]": 35,
    "tests/test_dl_tables.py::test_dl_tables[edge_k_early_stop_list_size_8]": 24,
    "tests/test_dl_tables.py::test_dl_tables[edge_k_early_stop_list_size_1]": 21,
    "unit/core/test_core.py::test_core_list[list_random_l4-1024-bit]": 35,
    "unit/core/test_core.py::test_core_list[list_random_l2-1024-bit]": 34,
    "unit/core/test_core.py::test_core_list[list_corners_l2-512-bit]": 34,
    "unit/core/test_core.py::test_core_list[list_random_l1-1024-bit]": 33,
    "unit/code_ctor/test_code_ctor.py::test_code_ctor[1024]": 35,
    "unit/code_ctor/test_code_ctor.py::test_code_ctor[512]": 30,
    "unit/code_ctor/test_code_ctor.py::test_code_ctor_dl": 20,
    "unit/leaf/test_leaf_core.py::test_leaf_core_special_leaves[1024-1]": 30,
    "unit/ram_wrappers/test_ram_wrappers.py::test_random_traffic[1p]": 25,
    "unit/rate_recovery/test_rate_recovery.py::test_rate_recovery": 28,
    "unit/crc_result/test_crc_result.py::test_crc_result[ul]": 30,
    "unit/crc_result/test_crc_result.py::test_crc_result[dl]": 20,
    "unit/leaf/test_leaf.py::test_leaf_reduce": 22,
    "tests/test_ul_jobs.py::test_ul_jobs[interleaver_reference]": 25,
    "tests/test_ul_jobs.py::test_ul_jobs[py3gpp_sc_reference]": 26,
    "tests/test_ul_jobs.py::test_ul_jobs[ilv_read_error_last_beat]": 20,
    "tests/test_ul_jobs.py::test_ul_jobs[ilv_read_errors_near_end]": 16,
    "tests/test_ul_jobs.py::test_ul_jobs[ilv_read_error_mid_span]": 19,
    "tests/test_ul_jobs.py::test_ul_jobs[ilv_unaligned_first_copy]": 18,
    "tests/test_ul_jobs.py::test_ul_jobs[ilv_large_jobs_back_to_back]": 17,
    "tests/test_ul_jobs.py::test_ul_jobs[ilv_n256_largest_e]": 16,
    "tests/test_ul_jobs.py::test_ul_jobs[ilv_n512_largest_e]": 13,
    "tests/test_dl_cover.py::test_dl_cover[table_reuse_with_full_result_queue]": 120,
    "tests/test_dl_cover.py::test_dl_cover[early_stop_during_schedule_build]": 110,
    "tests/test_ul_cover.py::test_ul_cover[codes_at_every_list_size]": 30,
    "tests/test_ul_cover.py::test_ul_cover[reset_in_busy_states]": 28,
    "tests/test_dl_stress.py::test_dl_stress[boundary_codes_set_3]": 63,
    "tests/test_dl_stress.py::test_dl_stress[resets_in_traffic]": 62,
    "tests/test_dl_stress.py::test_dl_stress[random_mix_with_stalls]": 59,
    "tests/test_dl_stress.py::test_dl_stress[largest_spans_and_full_counts]": 57,
    "tests/test_dl_stress.py::test_dl_stress[boundary_codes_set_2]": 55,
    "tests/test_dl_stress.py::test_dl_stress[packets_while_search_decodes]": 53,
    "tests/test_dl_stress.py::test_dl_stress[registers_during_decoding]": 52,
    "tests/test_dl_stress.py::test_dl_stress[boundary_codes_set_1]": 50,
    "tests/test_dl_stress.py::test_dl_stress[pop_and_submit_with_reads]": 45,
    "tests/test_ul_stress.py::test_ul_stress[boundary_codes_set_2]": 50,
    "tests/test_ul_stress.py::test_ul_stress[enable_toggled_in_traffic]": 42,
    "tests/test_ul_stress.py::test_ul_stress[random_ring_with_stalls]": 39,
    "tests/test_ul_stress.py::test_ul_stress[boundary_codes_set_1]": 40,
    "tests/test_ul_stress.py::test_ul_stress[resets_in_traffic]": 36,
    "tests/test_ul_stress.py::test_ul_stress[registers_during_decoding]": 31,
    "tests/test_dl_stress.py::test_dl_stress[short_codes_alternating]": 45,
    "tests/test_dl_stress.py::test_dl_stress[duplicates_in_dispatch_order]": 15,
    "tests/test_ul_stress.py::test_ul_stress[short_jobs_alternating_codes]": 15,
    "tests/test_ul_stress.py::test_ul_stress[reset_after_last_llr_beat]": 24,
    "tests/test_ul_stress.py::test_ul_stress[wide_and_narrow_gathers_alternating]": 21,
    "tests/test_ul_stress.py::test_ul_stress[halt_and_enable_around_wide_gathers]": 17,
    "tests/test_ul_stress.py::test_ul_stress[wide_gathers_on_a_wrapping_ring]": 16,
    "tests/test_dl_stress.py::test_dl_soak[drop_count_saturates]": 310,
    "tests/test_dl_drop.py::test_dl_drop[drop_with_full_result_queue]": 75,
    "tests/test_dl_one_core.py::test_dl_one_core[drop_with_full_result_queue]": 69,
    "tests/test_dl_one_core.py::test_dl_one_core[perf_search_mix_target]": 34,
    "tests/test_dl_one_core.py::test_dl_one_core[drop_with_decisions_queued]": 22,
    "tests/test_dl_one_core.py::test_dl_one_core[summary_cycles_exact]": 12,
    "tests/test_dl_one_core.py::test_dl_one_core[reset_in_busy_states]": 12,
    "unit/ch_mem/test_ch_mem.py::test_ch_mem[random_mix-1024]": 24,
    "unit/ch_mem/test_ch_mem.py::test_ch_mem[ilv_uplink-1024]": 18,
    "unit/ch_mem/test_ch_mem.py::test_ch_mem[read_during_combining-1024]": 16,
    "unit/ch_mem/test_ch_mem.py::test_ch_mem[repetition_long-1024]": 15,
    "unit/ch_mem/test_ch_mem.py::test_ch_mem[repetition_long-64]": 14,
    "unit/ch_mem/test_ch_mem.py::test_ch_mem[repetition_wrap-1024]": 12,
    "unit/ch_mem/test_ch_mem.py::test_ch_mem[puncturing_unaligned_start-1024]": 11,
    "unit/core/test_core.py::test_core_small_roots[8-1024-bit]": 21,
    "unit/core/test_core.py::test_core_small_roots[1-512-bit]": 19,
    "unit/core/test_core.py::test_core_small_roots[1-1024-bit]": 17,
    "unit/core/test_core.py::test_core_retry_cycles[1024-special]": 30,
    "unit/core/test_core.py::test_core_retry_cycles[512-special]": 15,
    "unit/core/test_core.py::test_core_retry[l1-1024-bit]": 15,
    "unit/core/test_core.py::test_core_retry[l4-512-special]": 15,
    "unit/core/test_core.py::test_core_retry[l8-1024-special]": 14,
    "unit/core/test_core.py::test_core_retry[l8-512-special]": 11,
    "unit/core/test_core.py::test_core_retry[l4-1024-special]": 10,
    "tests/test_dl_retry.py::test_dl_retry[saturated_discarded_children]": 48,
    "tests/test_dl_retry.py::test_dl_retry[random_seed_822]": 39,
    "tests/test_dl_retry.py::test_dl_retry[random_seed_821]": 35,
    "tests/test_dl_retry.py::test_dl_retry[list_sizes_2_and_4]": 18,
    "tests/test_dl_retry.py::test_dl_retry[early_terminated_attempts_retried]": 15,
    "tests/test_dl_retry.py::test_dl_retry[tied_metrics_at_retry_steps]": 13,
    "tests/test_ul_retry.py::test_ul_retry[n1024_list_size_8]": 35,
    "tests/test_ul_retry.py::test_ul_retry[random_ring_seed_922]": 23,
    "tests/test_ul_retry.py::test_ul_retry[random_ring_seed_921]": 23,
    "tests/test_ul_retry.py::test_ul_retry[back_to_back_with_retries]": 16,
    "tests/test_dl_perf.py::test_dl_perf_flips": 32,
    "tests/test_ul_jobs.py::test_ul_perf[perf_retry]": 20,
    "tests/test_ul_latency_sweep.py::test_ul_latency_sweep[interleaver_triangle_steps]": 590,
    "tests/test_ul_latency_sweep.py::test_ul_latency_sweep[repetition_k_high]": 545,
    "tests/test_ul_latency_sweep.py::test_ul_latency_sweep[shortened_and_punctured]": 455,
    "tests/test_ul_latency_sweep.py::test_ul_latency_sweep[repetition_k_low]": 385,
    "tests/test_ul_latency_sweep.py::test_ul_latency_sweep[interleaver_near_n]": 110,
    "tests/test_ul_latency_sweep.py::test_ul_latency_sweep[k_spread_largest_e]": 85,
    "tests/test_ul_latency_sweep.py::test_ul_latency_sweep[crc6]": 21,
}
SHORT = 10


def build_group(item):
    """The testbench build a case needs, or None for a case that builds nothing."""
    path = item.path.relative_to(DV).as_posix()
    if path.startswith("model/") or path == "unit/leaf/test_leaf_rules.py" or \
            item.originalname in ("test_lint_verilator", "test_lint_slang", "test_macro_choice"):
        return None
    parameters = dict(getattr(item, "callspec", None).params) if hasattr(item, "callspec") else {}
    if path.startswith("tests/"):
        if hasattr(item.module, "CASE_TOPS"):
            top = item.module.CASE_TOPS[parameters["case"]]
        else:
            top = getattr(item.module, "TOP", "lmt_dl" if "test_dl_" in path else "lmt_ul")
        # a module that sets top parameters has a build of its own
        top_parameters = sorted((getattr(item.module, "PARAMETERS", None) or {}).items())
        return top + "".join(f"_{name}_{value}" for name, value in top_parameters)
    if path in ("unit/core/test_core.py", "unit/leaf/test_leaf_core.py"):
        leaves = "special" if "special" in item.originalname else parameters.get("leaves", "bit")
        return f"lmt_core_{parameters.get('n_max')}_{leaves}"
    return f"{path}::{item.originalname}" + "".join(f"_{parameters[name]}" for name in ("n_max", "ports") if name in parameters)


# Runs after the -m and -k deselection, so that no deselected case opens a build.
@pytest.hookimpl(trylast=True)
def pytest_collection_modifyitems(config, items):
    """Orders the cases for the workers: first one case of every testbench, then the rest longest first.

    With --dist load and --maxschedchunk 1, pytest-xdist hands out the next case
    of this order whenever a worker runs short of work. Opening every build
    first keeps the workers from queueing on the lock of one build, and the
    short model tests fill the tail.
    """
    def weight(item):
        path = item.path.relative_to(DV)
        if path.parts[0] == "model":
            return 0
        return DURATIONS.get(f"{path.as_posix()}::{item.name}", SHORT)

    groups = {}
    for item in sorted(items, key=weight, reverse=True):
        groups.setdefault(build_group(item), []).append(item)
    groups.pop(None, None)
    openers = sorted((members[0] for members in groups.values()),
                     key=lambda item: sum(weight(member) for member in groups[build_group(item)]), reverse=True)
    opened = set(map(id, openers))
    items[:] = openers + sorted((item for item in items if id(item) not in opened), key=weight, reverse=True)
