# Logic BIST runs at the top, and the LBIST model on its own
import copy
import random

import pytest

from fr_scan_stimulus import x_free_masks
from model.fr_lbist_model import (
    MISR_DEGREES, MISR_FEEDBACK, PRPG_DEGREES, Prpg, expected_signature, misr, misr_step, plant_stuck_term,
    prpg_bits, prpg_words, refusal, run, run_headers, run_packets)
from model.fr_scan_model import (
    CHAIN_MASK, CHAINS, FLAG_CAPTURE, FLAG_DISCARD, FLAG_UNLOAD_ONLY, FLUSH, LAG, PATTERN, ST_COMMIT, Core,
    Geometry, ModelError, ScanModel, compare, crc16, decode_header, disabled, normal)


# model alone

def configured_model(configs, num_nodes=None, masks=None):
    model = ScanModel(num_nodes or len(configs), 16)
    model.feed(model.config_packet(configs))
    model.feed(model.mask_packet(masks or x_free_masks(model)))
    return model


def test_lbist_model_prpg():
    import galois

    GF2 = galois.GF(2)
    assert prpg_words(1, 3) == [0x0000_0001, 0x0000_0000, 0x0000_0001]
    rng = random.Random(1)
    for _ in range(4):
        seed = rng.getrandbits(64) or 1
        words = prpg_words(seed, 40)
        bits = prpg_bits(seed, 32 * 40)
        assert words[0] == seed & 0xFFFF_FFFF and words[1] == seed >> 32
        assert all((words[j] >> t) & 1 == bits[32 * j + t] for j in range(40) for t in range(32))
        # an independent LFSR from the characteristic polynomial, and the polynomial found from the bits
        characteristic = galois.Poly.Degrees(PRPG_DEGREES)
        lfsr = galois.FLFSR(characteristic.reverse(), state=GF2(bits[63::-1]))
        assert [int(b) for b in lfsr.step(len(bits))] == bits
        assert galois.berlekamp_massey(GF2(bits)) == characteristic
    assert galois.Poly.Degrees(PRPG_DEGREES).is_primitive()
    with pytest.raises(ModelError):
        Prpg(0)


def test_lbist_model_misr():
    import galois

    GF2 = galois.GF(2)
    assert misr_step(0x8000_0000, 0x8000_0001) == 0x8040_0006
    poly = galois.Poly.Degrees(MISR_DEGREES)
    assert poly.is_primitive()
    assert sum(1 << d for d in MISR_DEGREES if d < 32) == MISR_FEEDBACK
    # the signature is the sum of w_i x^(n - 1 - i) modulo the polynomial
    rng = random.Random(2)
    words = [rng.getrandbits(32) for _ in range(50)]
    total = galois.Poly([0], field=GF2)
    for word in words:
        total = total * galois.Poly.Degrees([1], field=GF2) + galois.Poly.Int(word, field=GF2)
    remainder = total % poly
    assert misr(words) == int(remainder)


def test_lbist_model_packets():
    configs = [normal(5, 16, warmup=2), disabled(), normal(11, 18, warmup=1)]
    geometry = Geometry(configs)
    seed = 0x0123_4567_89AB_CDEF
    packets = run_packets(geometry, seed, 3)
    headers = run_headers(geometry, 3)
    assert [(op, fl) for op, fl, _ in headers] == [
        (PATTERN, FLAG_CAPTURE | FLAG_DISCARD), (PATTERN, FLAG_CAPTURE), (PATTERN, FLAG_CAPTURE),
        (PATTERN, FLAG_UNLOAD_ONLY), (FLUSH, 0)]
    assert geometry.frame == 16 and geometry.frames == 19
    assert [len(p) - 2 for p in packets] == [10, 10, 10, 10, 1]
    assert packets[0][0] == 0x3500_0A00 and packets[4][0] == 0x4000_0100
    assert all(p[-1] == 0 for p in packets)
    # PRPG words run on over every payload, never over a header or trailer
    assert [w for p in packets for w in p[1:-1]] == prpg_words(seed, 41)
    good = run_packets(geometry, seed, 3, good_crc=True)
    for plain, checked in zip(packets, good):
        assert checked[1:-1] == plain[1:-1] and checked[0] >> 8 == plain[0] >> 8
        assert decode_header(checked[0]).crc_ok and crc16(checked[:-1]) == checked[-1]
    with pytest.raises(ModelError):
        run_headers(geometry, 0)


def test_lbist_model_run():
    rng = random.Random(3)
    configs = [normal(rng.randint(1, 16), 16 + rng.randint(0, 3), rng.randint(0, 3)) for _ in range(6)]
    model = configured_model(configs)
    seed = rng.getrandbits(64)
    signature = expected_signature(model, seed, 7)
    outcome = run(copy.deepcopy(model), seed, 7)
    assert outcome.signature == signature and outcome.unknown == 0 and outcome.completed == 7
    assert len(outcome.returned) == 9
    payload = [w for r in outcome.returned for w in r.words[1:-1]]
    assert misr(payload) == signature and outcome.payload_words == len(payload)
    for returned in outcome.returned:
        assert returned.words[0] & 0xFF == 0 and returned.words[-1] >> 16 == ST_COMMIT
        assert crc16(returned.words[:-1]) == returned.words[-1] & 0xFFFF
    # PATTERN 1 discards the unload, so the first packet returns zeros
    assert all(w == 0 for w in outcome.returned[0].words[1:-1])
    # earlier traffic, other chain contents and a pending response change nothing
    other = copy.deepcopy(model)
    other.feed(other.random_pattern(rng, FLAG_CAPTURE))
    other.feed(other.random_pattern(rng, 0))
    assert expected_signature(other, seed, 7) == signature
    assert expected_signature(model, seed ^ 1, 7) != signature
    assert expected_signature(model, seed, 6) != signature
    # a shift count short of the chain leaves history in the signature
    short = configured_model([normal(8, 12)])
    outcome = run(short, seed, 2)
    assert outcome.unknown != 0
    # open masks let the X sources into the signature
    opened = configured_model(configs, masks=[CHAIN_MASK] * len(configs))
    assert run(opened, seed, 3).unknown != 0
    # refused at the decision
    assert refusal(ScanModel(2, 16)) == "unconfigured"
    assert refusal(configured_model([normal(4, 16), compare(4, 1, 16)])) == "compare"
    with pytest.raises(ModelError):
        run(configured_model([normal(4, 16), compare(4, 1, 16)]), seed, 1)
    # ABORT after two packets
    partial = run(copy.deepcopy(model), seed, 7, packets=2)
    assert partial.completed == 2 and len(partial.returned) == 2


def test_lbist_model_stuck_term():
    rng = random.Random(4)
    for value in (0, 1):
        good = Core(3, 16)
        good.load(rng.getrandbits(CHAINS * 16))
        faulty = copy.deepcopy(good)
        plant_stuck_term(faulty, 10, 5, value)
        term = (good.cells[8] >> 15 & 1) & (good.cells[5] >> 27 & 1)
        good.capture()
        faulty.capture()
        differ = [(c, i) for i in range(16) for c in range(CHAINS) if (good.cells[i] ^ faulty.cells[i]) >> c & 1]
        assert differ == ([] if term == value else [(10, 5)])
    plant_stuck_term(faulty, 10, 5, None)
    assert faulty.stuck is None
