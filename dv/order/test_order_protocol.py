# ============================================================================
# test_order_protocol.py
# Leaf-cache protocol errors that the window checker must flag
# ============================================================================

from cocotb.triggers import ReadOnly, RisingEdge

from order_bench import Command, OrderBench
from order_model import OP_STOP, OPC_RESTART, OPC_STOP, RES_DONE, RES_RETRY
import watchdog

WATCHDOG_CYCLES = 20_000


@watchdog.test(WATCHDOG_CYCLES)
async def test_done_behind_retry(dut):
    """The leaf-cache model answers RES_RETRY to a RESTART and then RES_DONE
    to a younger STOP of its block, issued behind it. The checker's
    result-order flag must rise in the cycle of the RES_DONE and in no
    earlier one, and the run then ends with its assertion."""
    bench = OrderBench(dut, seed=47)
    resp = bench.responder
    resp.latency = (4, 4)
    resp.mshrs = 0
    block = 1 % bench.geometry.blocks
    resp.resident.discard(block)

    # the younger operation executes although its block has a retried one
    accept = resp.accept
    broken = []

    def accept_breaking(cycle, op):
        if op["kind"] == OP_STOP and not broken:
            broken.append(op["win"])
            resp.issued.append(op)
            resp.open_blocks.setdefault(op["block"], []).append(op["win"])
            return resp.respond(cycle, op["win"], RES_DONE, status=resp.execute(op),
                                block=op["block"])
        return accept(cycle, op)

    resp.accept = accept_breaking
    await bench.start()
    slot = block * bench.geometry.d
    bench.arm(slot, gen=5, owner=2, deadline=400)
    bench.ops_held = True
    restart = bench.send(Command(OPC_RESTART, slot=slot, gen=5, owner=2, deadline=800))
    stop = bench.send(Command(OPC_STOP, slot=slot, gen=5, owner=2, port=1))
    for _ in range(200):
        await RisingEdge(dut.clk)
        if stop.accept_cycle is not None:
            break
    assert stop.accept_cycle is not None, "STOP never entered the window"
    for _ in range(2):
        await RisingEdge(dut.clk)
    bench.ops_held = False

    flagged = []
    for _ in range(200):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.u_checker.result_early.value):
            flagged.append(bench.cycle)
        if any(win in broken and result == RES_DONE for _, win, result in resp.result_log):
            break
    await RisingEdge(dut.clk)

    retried = [cycle for cycle, win, result in resp.result_log if result == RES_RETRY]
    done = [cycle for cycle, win, result in resp.result_log if win in broken]
    assert retried and done, f"results seen {resp.result_log}, STOP window entry {broken}"
    assert retried[0] < done[0], f"RES_RETRY at {retried[0]}, RES_DONE at {done[0]}"
    assert flagged == [done[0]], \
        f"checker flagged cycles {flagged}, RES_DONE of the younger STOP at {done[0]}"
    assert restart.completion is None, "the retried RESTART completed before its reissue"
