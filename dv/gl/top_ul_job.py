"""lmt_ul on a netlist: N = 1024 jobs at L = 8, scored at the ports."""

import cocotb

from test_ul_jobs import LATENCY_TARGET, TARGET_JOBS, job
from ul_env import mother_length, start_env


async def target_job(dut, seed, target, ilv):
    """Runs TARGET_JOBS[target] at L = 8 alone on a core fresh from reset."""
    # A netlist keeps none of the core's internal signals, so the core trace
    # is left out and the record, status word and cycle count are checked.
    env, generator = await start_env(dut, seed, watchdog_cycles=600_000, trace=False)
    k_size, e_size, crc_length = TARGET_JOBS[target]
    work = job(generator, k_size, e_size, crc_length=crc_length, ilv=ilv, ebn0_db=4.0, list_size=8)
    assert mother_length(k_size, e_size) == 1024

    # The two cases below take about 1,100 and 1,650 cycles in RTL. A netlist
    # that never finishes its job fails after 4,000, because the default wait
    # of 60,000 cycles takes about an hour in Icarus.
    await env.submit([work])
    await env.wait_consumed(timeout=4_000)
    await env.finish()

    latency = env.latency(work)
    cocotb.log.info(f"K {k_size} E {e_size} L 8 ilv {int(ilv)}: last LLR beat to result response {latency} cycles "
                    f"(target {LATENCY_TARGET}), decode {env.decode_cycles(work)} cycles")
    assert latency is not None and latency <= LATENCY_TARGET, f"latency {latency}, target {LATENCY_TARGET}"


@cocotb.test()
async def one_job_list_size_8(dut):
    """The firmware example (K = 120, E = 1,600, CRC-11, ilv = 1) at L = 8 on an idle core, whose
    row gather reads both ports of the LLR buffer macros once the job is loaded."""
    await target_job(dut, 21, 0, ilv=True)


@cocotb.test()
async def one_job_without_interleaver(dut):
    """The target job (K = 512, E = 1,060, CRC-11, ilv = 0) at L = 8 on an idle core. The wide
    gather stays idle, and its lane enables come from counters that such a job starts at zero."""
    await target_job(dut, 24, 2, ilv=False)
