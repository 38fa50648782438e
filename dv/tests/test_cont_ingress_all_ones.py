import cocotb

from test_cont import with_context
from test_cont_answer_sweep import INGRESS_OFFSETS, LATER_OFFSETS, live_answer_sweep


@cocotb.test()
@with_context
async def test_requester_event_as_ingress_answer_leaves_all_ones(dut):
    """Side B gets an FLR or a link down with its input first sampled at the edge after RX A takes a 1 KB read of
    host A, with ALL_ONES set on side A, so the read is still in the receive pipeline and gets four completions of
    all-ones data at ingress. Side A then gets a hot reset, FLR or link down with its input first sampled at every
    edge from the one after B's to three after the edge at which that response leaves TX A without the second
    event, and inside its second to fourth completion. The read is never forwarded, the response leaves whole or
    not at all, the record keeps B's event, the flush finishes, the bridge re-arms once both hosts arm, and traffic
    crosses both ways afterwards."""
    await live_answer_sweep(dut, "ingress_answer_all_ones_tourmaline", 1024, True, INGRESS_OFFSETS + LATER_OFFSETS,
                            ingress=True)
