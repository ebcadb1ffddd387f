import pytest

from model_drive import short_config
from lormodel import RefModel

ZERO = [0] * 4
FFE_MAIN = 4
FFE_PRECURSOR = 3
REFUSED_CYCLES = 2
ROLE_MASTER = 1 << 2


def block_sizes(reduced):
    """Base, stride, blocks, taps of each window block, from the interface tables."""
    return {
        "echo": (0x8000, 0x400, 4, 32 if reduced else 224),
        "next": (0x9000, 0x100, 12, 12 if reduced else 48),
        "ffe": (0xA000, 0x40, 4, 16),
        "dfe": (0xA100, 0x80, 4, 24),
    }


def expected_answer(addr, write, strobe, ref_pair, reduced):
    """'unmapped', 'refused' or None for a window access with DP_READY high."""
    for block, (base, stride, blocks, taps) in block_sizes(reduced).items():
        number, offset = divmod(addr - base, stride)
        if 0 <= number < blocks and offset >> 2 < taps:
            tap = offset >> 2
            break
    else:
        return "unmapped"
    if write and strobe != 0xF:
        return "unmapped"
    if write and block == "ffe" and (tap == FFE_MAIN or (tap == FFE_PRECURSOR and number == ref_pair)):
        return "refused"
    return None


@pytest.mark.parametrize("reduced", [True, False])
@pytest.mark.parametrize("ref_pair", [0, 3])
def test_window_errors_over_every_address(reduced, ref_pair):
    model = RefModel(short_config(start=False), reduced=reduced)
    request = 3 * 5 + 1
    counts = {"unmapped": 0, "refused": 0, None: 0}
    for addr in range(0x8000, 0x10000, 4):
        for write, strobe in ((False, 0), (True, 0xF), (True, 0x7)):
            access = model.coef_request(addr, write, 0, window=5, slot=1, strobe=strobe,
                                        pair_map=(0, 1, 2, 3), ref_pair=ref_pair)
            answer = expected_answer(addr, write, strobe, ref_pair, reduced)
            counts[answer] += 1
            assert access.err == (answer is not None), (hex(addr), write, strobe)
            if answer == "unmapped":
                assert access.done == request, hex(addr)
            elif answer == "refused":
                assert access.done == request + REFUSED_CYCLES, hex(addr)
            else:
                assert access.done > request + REFUSED_CYCLES, hex(addr)
    # Four main taps and one precursor, each written with the full strobe
    assert counts["refused"] == 5


def test_role_follows_the_copy_of_each_window():
    cfg = short_config(start=False)
    model = RefModel(cfg)
    seen = []
    for window, (data, strobe) in enumerate([(ROLE_MASTER, 0xF), (0, 0xE), (0, 0x1),
                                             (ROLE_MASTER | 2 << 4, 0x1), (2 << 4, 0xF)]):
        cfg.write(0x0004, data, strobe)
        seen.append(model.step(ZERO, ZERO).role_master)
        assert model.window == window + 1
    assert seen == [1, 1, 0, 1, 0]
