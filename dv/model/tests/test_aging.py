# Anti-aging writes, AGE_CTRL fields and the request timing rule

import pytest

from igp_model import aging, block, sram
from igp_model.health import health


def test_writes_are_complements_in_address_order():
    p16 = sram.to_p16(sram.make_device(5))
    readout = sram.prng_readouts(p16, 1, seed=0x1234)[0]
    plan = aging.writes(readout)
    assert [address for address, _ in plan] == list(range(94))
    for address, data in plan:
        assert data == readout[address] ^ 0xFFFFFFFF
        assert data | readout[address] == 0xFFFFFFFF and data & readout[address] == 0


def test_no_write_with_the_enable_clear():
    readout = sram.prng_readouts([0x8000] * sram.CELLS, 1, seed=3)[0]
    assert aging.writes(readout, enable=False) == []
    assert aging.command_writes([readout] * 16, enable=False) == [[]] * 16


def test_writes_ignore_the_health_result():
    # An all-zero readout fails both health tests and is still written in full
    assert not health([0] * 94)[0]
    plan = aging.writes([0] * 94)
    assert len(plan) == 94
    assert all(data == 0xFFFFFFFF for _, data in plan)
    stuck = aging.writes([0x5A5AC3C3] * 94)
    assert all(data == 0xA5A53C3C for _, data in stuck)


def test_command_writes_follow_each_readout():
    p16 = sram.to_p16(sram.make_device(6))
    readouts = sram.prng_readouts(p16, 16, seed=77)
    plans = aging.command_writes(readouts)
    assert len(plans) == 16
    for readout, plan in zip(readouts, plans):
        assert plan == aging.writes(readout)
    assert plans[0] != plans[1]


def test_readout_length_is_checked():
    with pytest.raises(ValueError):
        aging.writes([0] * 93)


def test_age_ctrl_fields():
    assert aging.AGE_CTRL_RESET == aging.age_ctrl(True, 0) == 0x1
    assert aging.age_ctrl(False, 0) == 0
    assert aging.age_ctrl(True, 0xFFFF) == 0xFFFF0001
    assert aging.age_ctrl(False, 300) == 300 << 16
    assert aging.age_fields(0xFFFFFFFF) == (True, 0xFFFF)
    assert aging.age_fields(0x0000FFFE) == (False, 0)
    with pytest.raises(ValueError):
        aging.age_ctrl(True, 0x10000)


def test_request_timing():
    # H cycles up to the last write, then H + dwell more
    assert aging.held_after_last_write(400, 0) == 400
    assert aging.request_high_cycles(400, 0) == 800
    assert aging.request_high_cycles(400, 1000) == 1800
    for held in (1, 17, 500):
        for dwell in (0, 1, 65535):
            total = aging.request_high_cycles(held, dwell)
            assert total == held + aging.held_after_last_write(held, dwell)


def test_counters_cannot_overflow():
    # The largest register values with the longest uptake still fit 18 bits
    assert aging.held_bound(0xFFFF, 0xFFFF, 1023) < 132100
    assert aging.held_bound(0xFFFF, 0xFFFF, 1023) + 0xFFFF < 197635
    assert aging.counters_fit(0xFFFF, 0xFFFF, 0xFFFF, 1023)
    assert not aging.counters_fit(0xFFFF, 0xFFFF, 0xFFFF, 1 << 17)


def test_fault_status():
    assert block.STATUS["ERR_FAULT"] == 0x0B
    assert block.STATUS_NAME[0x0B] == "ERR_FAULT"


def test_strobed_writes():
    assert aging.written_age_ctrl(0x1, 0xFFFFFFFF) == 0xFFFF0001
    assert aging.written_age_ctrl(0xFFFF0001, 0x00AB0000, strobes=0x4) == 0xFFAB0001
    assert aging.written_age_ctrl(0xFFFF0001, 0x12340000, strobes=0x8) == 0x12FF0001
    assert aging.written_age_ctrl(0x00640001, 0x0, strobes=0x1) == 0x00640000
    assert aging.written_age_ctrl(0x00640001, 0xFFFFFFFF, strobes=0x0) == 0x00640001
