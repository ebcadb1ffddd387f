"""lor_lms_update alone against the update rule, with the rounding in focus."""

import os
import random
from collections import Counter

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

import lms_model as m
from unit_bench import to_signed

PROD_W = int(os.environ["LOR_UPDATE_PROD_W"])
MU_MAX = 31
GROUP_CODE = {name: code for code, name in enumerate(m.GROUPS)}


def split(rng, product):
    """A carry-save pair that adds to the product modulo 2^PROD_W, mostly random."""
    mask = (1 << PROD_W) - 1
    sum_word = rng.choice([rng.getrandbits(PROD_W), rng.getrandbits(PROD_W), product & mask, 0])
    return sum_word, (product - sum_word) & mask


def every_product():
    """Every product, shift and sign of the step, twice with other pairs."""
    for _ in range(2):
        for product in range(-(1 << (PROD_W - 1)), 1 << (PROD_W - 1)):
            for mu in range(MU_MAX + 1):
                for group in ("ec_head", "ffe"):
                    yield product, mu, group


def near_halves(rng, count):
    """Products on, next to and away from exact halves, within the lane's range."""
    limit = 1 << (PROD_W - 2)
    for _ in range(count):
        mu = rng.randrange(MU_MAX + 1)
        group = rng.choice(m.GROUPS)
        if mu == 0 or rng.random() < 0.1:
            product = rng.randrange(-limit, limit + 1)
        else:
            whole = rng.randrange(-limit, limit + 1) >> mu
            offset = rng.choice([-1, 0, 0, 1, rng.randrange(1 << mu)])
            product = (whole << mu) + (1 << (mu - 1)) + offset
            product = max(-limit, min(limit, product))
        yield product, mu, group


def is_half(product, mu):
    return mu > 0 and product % (1 << mu) == 1 << (mu - 1)


@cocotb.test()
async def rounding(dut):
    rng = random.Random(11)
    exhaustive = PROD_W <= 12
    cases = every_product() if exhaustive else near_halves(rng, 40000)

    dut.update_i.value = 0
    dut.write_i.value = 0
    dut.write_coef_i.value = 0
    dut.clear_i.value = 0
    dut.sum_i.value = 0
    dut.carry_i.value = 0
    dut.coef_i.value = 0
    dut.negate_i.value = 0
    dut.mu_i.value = 0
    dut.leak_i.value = 0
    dut.group_i.value = 0
    dut.rst_ni.value = 0
    await Timer(3, unit="ns")
    dut.rst_ni.value = 1
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start(start_high=False))

    # An operation enters stage 2 in one cycle, its group follows in the next
    # and its register is read one cycle after that
    stats = Counter()
    errors = []
    in_flight = []
    for case in list(cases) + [None, None]:
        await FallingEdge(dut.clk_i)
        if len(in_flight) == 2:
            expected, label = in_flight.pop(0)
            got = to_signed(int(dut.coef_o.value), m.COEF_W)
            if expected is not None and (not int(dut.wen_o.value) or got != expected):
                errors.append(f"{label}: wrote {got}, expected {expected}")
        if in_flight:
            dut.group_i.value = GROUP_CODE[in_flight[-1][1][0]]
        if case is None:
            dut.update_i.value = 0
            in_flight.append((None, ("ec_head",)))
            continue
        product, mu, group = case
        width = m.REG_WIDTH[group]
        # Small coefficients and leaks keep most results clear of saturation
        coef = rng.randrange(-(1 << (width - 1)), 1 << (width - 1)) >> rng.choice([0, 8, 20])
        lam = rng.choice([0, 0, 0, rng.randrange(1, 32)])
        sum_word, carry_word = split(rng, product)
        dut.update_i.value = 1
        dut.sum_i.value = sum_word
        dut.carry_i.value = carry_word
        dut.coef_i.value = coef & ((1 << m.COEF_W) - 1)
        dut.negate_i.value = int(group == "ffe")
        dut.mu_i.value = mu
        dut.leak_i.value = lam
        expected = m.update(group, coef, product, 1, mu, lam)
        in_flight.append((expected, (group, product, mu, coef, lam)))
        if is_half(product, mu):
            side = "neg" if product < 0 else "pos"
            stats[f"half_{side}_{'negated' if group == 'ffe' else 'kept'}"] += 1
        stats["cases"] += 1
        if len(errors) >= 20:
            break

    dut._log.info("rounding cases: %s", dict(sorted(stats.items())))
    assert not errors, f"{len(errors)} mismatches, first: " + "; ".join(errors[:8])
    for event in ("half_neg_negated", "half_neg_kept", "half_pos_negated", "half_pos_kept"):
        assert stats[event] > 0, f"no case {event}"
