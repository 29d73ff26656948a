"""lmt_ul on a netlist: one N = 1024 job at L = 8, scored at the ports."""

import cocotb

from test_ul_jobs import LATENCY_TARGET, TARGET_JOBS, job
from ul_env import mother_length, start_env


@cocotb.test()
async def one_job_list_size_8(dut):
    """The firmware example (K = 120, E = 1,600, CRC-11, ilv = 1) at L = 8 on an idle core, whose
    row gather reads both ports of the LLR buffer macros once the job is loaded."""
    # A netlist keeps none of the core's internal signals, so the core trace
    # is left out and the record, status word and cycle count are checked.
    env, generator = await start_env(dut, 21, watchdog_cycles=600_000, trace=False)
    k_size, e_size, crc_length = TARGET_JOBS[0]
    work = job(generator, k_size, e_size, crc_length=crc_length, ilv=True, ebn0_db=4.0, list_size=8)
    assert mother_length(k_size, e_size) == 1024

    # The job takes about 1,000 cycles in RTL. A netlist that never finishes
    # it fails after 4,000, because the default wait of 60,000 cycles takes
    # about an hour in Icarus.
    await env.submit([work])
    await env.wait_consumed(timeout=4_000)
    await env.finish()

    latency = env.latency(work)
    cocotb.log.info(f"K {k_size} E {e_size} L 8: last LLR beat to result response {latency} cycles "
                    f"(target {LATENCY_TARGET}), decode {env.decode_cycles(work)} cycles")
    assert latency is not None and latency <= LATENCY_TARGET, f"latency {latency}, target {LATENCY_TARGET}"
