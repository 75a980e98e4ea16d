# Scan transaction model against hand-worked cases and independent forms
import binascii
import random

import numpy as np
import pytest

from model.fr_scan_model import (
    CHAIN_MASK, CHAINS, CLEAR, CONFIG, DISABLED, DROP_HDR_CRC, DROP_LENGTH, DROP_PAYLOAD_CRC, DROP_RESYNC,
    DROP_UNCONFIGURED, DROP_CFG_REJECT, FLAG_CAPTURE, FLAG_DISCARD, FLUSH, GF2, LAG, MASK, PATTERN, STATUS,
    ST_COMMIT, ST_CRC_ERR, ST_DROPPED, ST_RESYNC, ST_UNCONFIGURED, Core, Encoder, Geometry, ModelError,
    NodeConfig, ScanModel, compact, compactor_matrix, compare, config_reject_reason, crc8, crc16, dcmp_table, decode_header,
    encode_rate, header, normal, packet, pad_config_payload, payload_slot, ring_config_payload, ring_config_words,
    ring_words, unring_words, unpack_words)


def crc8_bytes(data):
    crc = 0xFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = ((crc << 1) ^ 0x07) & 0xFF if crc & 0x80 else (crc << 1) & 0xFF
    return crc


def test_clear_packet_example():
    assert packet(CLEAR) == [0x600000EE, 0x0000C1F2]


def test_crc_against_bytewise_forms():
    rng = random.Random(3)
    for _ in range(200):
        words = [rng.getrandbits(32) for _ in range(rng.randint(1, 6))]
        data = b"".join(w.to_bytes(4, "big") for w in words)
        assert crc16(words) == binascii.crc_hqx(data, 0xFFFF)
        value = rng.getrandbits(24)
        assert crc8(value) == crc8_bytes(value.to_bytes(3, "big"))


def test_header_fields():
    word = header(PATTERN, FLAG_CAPTURE | FLAG_DISCARD, 0x1234)
    fields = decode_header(word)
    assert (fields.opcode, fields.flags, fields.length, fields.crc_ok) == (PATTERN, 5, 0x1234, True)
    assert not decode_header(word ^ 0x100).crc_ok


def test_config_word_layout():
    cfg = NodeConfig(True, 10, 1, True, 6, 300)
    assert cfg.encode() == 1 | 10 << 4 | 1 << 9 | 1 << 11 | 6 << 12 | 300 << 16
    assert NodeConfig.decode(cfg.encode()) == cfg
    assert cfg.stimulus == 6


def test_config_rejection_rules():
    good = [normal(5, 16), DISABLED]
    assert config_reject_reason(good) is None
    cases = [
        [NodeConfig(True, 5, 0, False, 0, 16, reserved=2), DISABLED],
        [normal(5, 16), NodeConfig(False, 3, 0, False, 0, 0)],
        [normal(5, 16), NodeConfig(True, 0, 0, False, 0, 4)],
        [normal(5, 16), NodeConfig(True, 17, 0, False, 0, 4)],
        [normal(5, 16), NodeConfig(True, 4, 0, False, 0, 0)],
        [NodeConfig(True, 5, 3, False, 0, 16), DISABLED],
        [NodeConfig(True, 4, 1, True, 0, 16), DISABLED],
        [DISABLED, DISABLED],
        [NodeConfig(True, 16, 0, False, 15, 65535), normal(16, 1)],
    ]
    for configs in cases:
        assert config_reject_reason(configs) is not None, configs
    assert config_reject_reason([compare(1, 1, 8), DISABLED]) is None
    assert config_reject_reason([compare(1, 1, 8), DISABLED], has_compare=False) is not None
    # W = 5 with O = 8 in normal mode overwrites the next slot
    assert config_reject_reason([NodeConfig(True, 5, 3, False, 0, 8)]) is not None


def test_geometry_example():
    geometry = Geometry([normal(5, 4), DISABLED, normal(3, 2, warmup=1)])
    assert geometry.frame == 8
    assert geometry.prefix[2] == 5 and geometry.rank[2] == 1
    assert geometry.frames == 4 and geometry.pattern_words == 1
    assert geometry.flush_words == 1


def test_ring_config_small_frame():
    # F = 8 is paced, so S is one ring word: 1 stride word, 0 stride bits
    configs = [normal(5, 4), DISABLED, normal(3, 2, warmup=1)]
    assert ring_config_payload(configs) == [
        4 | 1 << 17,
        configs[0].encode(), 4,
        0, 0,
        configs[2].encode(), 3 | 5 << 22 | 1 << 27,
    ]


def test_ring_config_wide_frame():
    # eight nodes of 16 bits, one disabled, then 13 bits: F = 141 is not paced, so S = F
    configs = [normal(16, 20, warmup=3)] * 4 + [DISABLED] + [normal(16, 20, warmup=3)] * 4 + [normal(13, 300, 15)]
    words = ring_config_payload(configs)
    assert len(words) == 1 + 2 * len(configs)
    assert config_reject_reason(configs) is None
    assert words[0] == 315 | 4 << 17 | 13 << 22
    assert words[2 * 4 + 1:2 * 4 + 3] == [0, 0]
    # node 5 follows four enabled nodes: prefix 64 is 2 words, rank 4
    assert words[2 * 5 + 2] == 23 | 2 << 17 | 0 << 22 | 4 << 27
    # node 9: prefix 128 is 4 words, rank 8
    assert words[2 * 9 + 2] == 315 | 4 << 17 | 0 << 22 | 8 << 27
    assert words[2 * 9 + 1] == configs[9].encode()
    # the largest N, 65,550, needs the 17th bit of N and of the span
    configs = [DISABLED, normal(1, 65535, 15)]
    assert config_reject_reason(configs) is None
    assert ring_config_payload(configs) == [65550 | 1 << 17, 0, 0, configs[1].encode(), 65550]


def test_ring_config_packet_round_trip():
    rng = random.Random(11)
    for _ in range(50):
        configs = [normal(rng.randint(1, 16), rng.randint(1, 40), rng.randint(0, 15)) if rng.random() < 0.7
                   else DISABLED for _ in range(rng.randint(1, 32))]
        words = packet(CONFIG, 0, [c.encode() for c in configs])
        ring = ring_config_words(words)
        assert ring[0] == words[0] and ring[-1] == words[-1]
        assert len(ring) == len(words) + 1 + len(configs)
        assert pad_config_payload(ring[1:-1]) == words[1:-1]
        geometry = Geometry(configs)
        for n in range(len(configs)):
            geo = ring[2 + 2 * n + 1]
            if not configs[n].enabled:
                assert geo == 0
                continue
            prefix = (geo >> 17 & 0x1F) * 32 + (geo >> 22 & 0x1F)
            assert prefix == geometry.prefix[n] and geo >> 27 == geometry.rank[n]
            assert geo & 0x1FFFF == configs[n].warmup + configs[n].shifts
        stride = (ring[1] >> 17 & 0x1F) * 32 + (ring[1] >> 22 & 0x1F)
        assert stride >= 32 and stride % 32 == 0 or stride == geometry.frame >= 128
        assert ring[1] & 0x1FFFF == geometry.frames and ring[1] >> 27 == 0


def test_ring_repack_round_trip():
    rng = random.Random(5)
    for frame in (1, 26, 31, 32, 33, 100, 127):
        geometry = Geometry([normal(min(16, frame), 4)] + [DISABLED] * 0)
        if frame > 16:
            widths = []
            left = frame
            while left:
                widths.append(min(16, left))
                left -= widths[-1]
            geometry = Geometry([normal(w, 9) for w in widths])
        words = [rng.getrandbits(32) for _ in range(geometry.pattern_words)]
        words[-1] &= (1 << ((geometry.frames * geometry.frame - 1) % 32 + 1)) - 1
        ring = ring_words(words, geometry, geometry.frames)
        assert len(ring) == geometry.frames * geometry.ring_frame_words
        assert unring_words(ring, geometry, len(words)) == words


def test_decompressor_matches_wording():
    table = dcmp_table()
    rng = random.Random(7)
    for _ in range(300):
        state = rng.getrandbits(48)
        inputs = rng.getrandbits(8)
        assert table.step(state, inputs) == table.step_reference(state, inputs)
        assert table.phase_shift(state) == table.phase_shift_reference(state)


def test_two_step_slot():
    table = dcmp_table()
    state = table.slot(0, 0x1A5, 9)
    assert state == table.step(table.step(0, 0xA5), 0x1)
    assert table.slot(0, 0xFFFF, 3) == table.step(0, 0x7)


def test_compactor_against_matrix():
    rng = random.Random(11)
    for outputs in (1, 2, 4, 8):
        for _ in range(50):
            scan_out = rng.getrandbits(64)
            mask = rng.getrandbits(64)
            matrix = compactor_matrix(mask, outputs)
            vector = GF2(np.array([(scan_out >> c) & 1 for c in range(CHAINS)], dtype=np.uint8))
            expected = sum(int(b) << o for o, b in enumerate(matrix @ vector))
            assert compact(scan_out, mask, outputs) == expected
        # every unmasked chain is seen by exactly one output
        full = compactor_matrix(CHAIN_MASK, outputs)
        assert np.all(np.array(full).sum(axis=0) == 1)
        assert np.linalg.matrix_rank(np.array(full, dtype=float)) == outputs


def test_encoder_cells_match_simulation():
    rng = random.Random(13)
    encoder = Encoder(8, 6, 16, 16)
    slots = [rng.getrandbits(8) for _ in range(22)]
    core = encoder.expand(slots)
    for (c, i), equation in list(encoder.cells.items())[::37]:
        value = 0
        for k, bits in enumerate(slots):
            for t in range(8):
                if (equation >> (8 * k + t)) & 1:
                    value ^= (bits >> t) & 1
        assert value == (core.cells[i] >> c) & 1


def test_encoding_rate():
    rate = encode_rate(trials=1000, seed=1)
    print(f"encoding: {100 * rate:.1f} percent of 1,000 cubes with 2 percent care bits (required 99)")
    assert rate >= 0.99


def single_node_model(cfg, chain_len=4):
    model = ScanModel(num_nodes=2, chain_len=chain_len)
    for core in model.cores:
        core.load(0)
    model.feed(model.config_packet([cfg, DISABLED]))
    return model


def test_response_lag_over_pattern_and_flush():
    # one node, W = 1, O = 1, three shifts; chain c holds c % 2 in every cell, so the first shift unloads 0xAA..
    cfg = normal(1, 3, outputs_code=0)
    model = single_node_model(cfg)
    for core in model.cores:
        for i in range(core.length):
            core.cells[i] = 0x5555_5555_5555_5555 if i % 2 else 0xAAAA_AAAA_AAAA_AAAA
    first = model.feed(model.pattern_packet({0: [0, 0, 0]}))[0]
    geometry = model.geometry
    # 32 ones XOR to zero, so every response is 0 except via the mask
    assert [payload_slot(first.words[1:-1], geometry, 0, k) for k in range(3)] == [0, 0, 0]
    model.feed(model.mask_packet([1]))
    for i in range(model.cores[0].length):
        model.cores[0].cells[i] = 1 if i in (1, 3) else 0
    second = model.feed(model.pattern_packet({0: [0, 0, 0]}))[0]
    flush = model.feed(model.flush_packet())[0]
    # previous pattern's shifts 1 and 2 land in slots 0 and 1 (masked then only by the old mask)
    assert payload_slot(second.words[1:-1], geometry, 0, 2) == 1
    assert [payload_slot(flush.words[1:-1], geometry, 0, k) for k in range(2)] == [0, 1]


def test_compare_first_fail_and_status():
    cfg = compare(1, 0, 2)
    model = single_node_model(cfg)
    model.cores[0].cells = [0] * model.chain_len
    model.cores[0].cells[-1] = 1
    model.feed(model.mask_packet([1]))
    # slot bits: stimulus, expected, mask; shift 0 unloads 1 and shift 1 unloads 0
    model.feed(model.pattern_packet({0: [0, 0]}))
    model.feed(model.flush_packet({0: [0b110, 0b100]}))
    assert not model.nodes[0].fail
    model.cores[0].cells[-1] = 1
    model.feed(model.pattern_packet({0: [0, 0]}))
    model.feed(model.flush_packet({0: [0b110, 0b110]}))
    status = model.feed(packet(STATUS, 0, [0, 0]))[0]
    # shift 1 of pattern 1 expected 1 and saw 0
    assert status.words[1] == (1 << 31) | (1 << 16) | 1
    model.feed(packet(CLEAR))
    assert model.feed(packet(STATUS, 0, [0, 0]))[0].words[1] == 0


def test_head_rules():
    model = ScanModel(num_nodes=2, chain_len=4)
    configs = [normal(4, 4), normal(2, 4)]
    good_config = model.config_packet(configs)
    # straight after reset the hunt drops the PATTERN header as one word and passes over its payload
    geometry = Geometry(configs)
    pattern = model.pattern_packet({0: [1] * 4, 1: [2] * 4}, geometry=geometry)
    assert model.feed(pattern) == []
    assert model.counters[DROP_UNCONFIGURED] == 1
    returned = model.feed(good_config)
    assert returned[0].status == ST_COMMIT | ST_DROPPED
    # bad header CRC: hunt, unconfigured and resync
    bad = list(pattern)
    bad[0] ^= 1
    assert model.feed(bad) == []
    assert model.counters[DROP_HDR_CRC] == 1 and not model.configured and model.resync
    model.feed(good_config)
    # wrong length PATTERN header enters resync, then a plain PATTERN is skipped
    model.feed(packet(PATTERN, 0, [0] * 3)[:1])
    assert model.counters[DROP_LENGTH] == 1 and model.resync
    assert model.feed(pattern) == []
    assert model.counters[DROP_RESYNC] == 1
    status = model.feed(packet(STATUS, 0, [0, 0]))[0].status
    assert status == ST_COMMIT | ST_DROPPED | ST_RESYNC
    # a discard-unload PATTERN ends resync, unless its CRC fails
    discard = model.pattern_packet({0: [0] * 4, 1: [0] * 4}, FLAG_DISCARD)
    broken = list(discard)
    broken[1] ^= 4
    assert model.feed(broken)[0].status == ST_CRC_ERR | ST_DROPPED | ST_RESYNC
    assert model.counters[DROP_PAYLOAD_CRC] == 1
    assert model.feed(discard)[0].status == ST_COMMIT
    # rejected CONFIG
    model.feed(model.config_packet([DISABLED, DISABLED]))
    assert model.counters[DROP_CFG_REJECT] == 1 and not model.configured
    # CONFIG with a bad CRC-16 is dropped whole
    config = list(good_config)
    config[-1] ^= 1
    assert model.feed(config) == []
    assert model.counters[DROP_PAYLOAD_CRC] == 2
    assert model.feed(packet(CLEAR))[0].status == ST_COMMIT | ST_DROPPED | ST_UNCONFIGURED
    assert model.counters == [0] * 6


def test_length_checked_by_state():
    model = ScanModel(num_nodes=2, chain_len=4)
    configs = [normal(4, 4), normal(2, 4)]
    model.feed(model.config_packet(configs))
    pattern = model.random_pattern(random.Random(3))
    # a dropped CONFIG leaves no figures: any length is skipped as unconfigured
    config = model.config_packet(configs)
    config[-1] ^= 1
    model.feed(config)
    assert model.feed(pattern) == [] and model.counters[DROP_UNCONFIGURED] == 1 and not model.resync
    model.feed(packet(PATTERN, 0, [0] * (len(pattern) - 1)))
    assert model.counters[DROP_UNCONFIGURED] == 2 and model.counters[DROP_LENGTH] == 0 and not model.resync
    # configured, a wrong length is a length drop, and in resync as well
    model.feed(model.config_packet(configs))
    model.feed([header(MASK, 0, 5)])
    assert model.counters[DROP_LENGTH] == 1 and model.resync
    model.feed([header(MASK, 0, 5)])
    assert model.counters[DROP_LENGTH] == 2 and model.resync and model.configured
    assert model.feed(model.mask_packet([0, 0])) == [] and model.counters[DROP_RESYNC] == 1


def test_unconfigured_format_error_and_hunt():
    model = ScanModel(num_nodes=2, chain_len=4)
    # a CONFIG with flags set is a format error; the hunt starts at the next word
    bad = packet(CONFIG, 1, [0, 0])
    assert model.feed(bad) == []
    assert model.counters[DROP_LENGTH] == 1
    returned = model.feed(packet(CLEAR))
    assert len(returned) == 1 and returned[0].words[0] == 0x600000EE


def configured_pair():
    model = ScanModel(num_nodes=2, chain_len=4)
    configs = [normal(4, 4), normal(2, 4)]
    model.feed(model.config_packet(configs))
    return model, configs


def test_hunt_counts_first_bad_crc8():
    model, configs = configured_pair()
    pattern = model.random_pattern(random.Random(5))
    lost = list(pattern)
    lost[0] ^= 1 << 8
    # a format error starts the hunt, still configured and out of resync
    assert model.feed([header(STATUS, 2, 2)]) == []
    assert model.hunting and model.configured and not model.resync
    # the lost header behind it is counted once, and a second bad word in the same hunt is not
    model.feed(lost[:1])
    assert model.counters[DROP_HDR_CRC] == 1 and not model.configured and model.resync
    model.feed([lost[0]])
    assert model.counters[DROP_HDR_CRC] == 1
    # the hunt ends at the CONFIG, so the next hunt counts its own bad word
    assert model.feed(model.config_packet(configs))[0].status == ST_COMMIT | ST_DROPPED
    assert not model.hunting
    model.feed([header(MASK, 0, 3), lost[0]])
    assert model.counters[DROP_HDR_CRC] == 2 and model.counters[DROP_LENGTH] == 2


def test_hunt_finds_good_header_at_once():
    model, _ = configured_pair()
    model.feed([header(PATTERN, 0, 3)])
    assert model.hunting and model.resync and model.configured
    # a plain PATTERN of the right length right behind it is skipped by its length in resync
    pattern = model.random_pattern(random.Random(6))
    assert model.feed(pattern) == []
    assert model.counters[DROP_RESYNC] == 1 and not model.hunting and model.configured
    assert model.counters[DROP_HDR_CRC] == 0
    status = model.feed(packet(STATUS, 0, [0, 0]))[0].status
    assert status == ST_COMMIT | ST_DROPPED | ST_RESYNC


def test_hunt_drops_unconfigured_alias_as_one_word():
    model, configs = configured_pair()
    # the MASK alias claims 40 words, more than the whole recovery behind it
    alias = header(MASK, 0, 40)
    noise = alias ^ 1
    model.feed(packet(PATTERN, 0, [0] * 3)[:1])
    model.feed([noise, alias, noise, alias])
    assert model.counters[DROP_LENGTH] == 1 and model.counters[DROP_HDR_CRC] == 1
    assert model.counters[DROP_UNCONFIGURED] == 2 and model.hunting and not model.configured
    returned = model.feed(model.config_packet(configs) + [noise])
    assert len(returned) == 1 and returned[0].status == ST_COMMIT | ST_DROPPED
    # outside a hunt an unconfigured head still skips by the header length
    model.feed(packet(CONFIG, 0, [0] * 3))
    model.feed(model.config_packet([DISABLED, DISABLED]))
    assert not model.hunting and not model.configured
    assert model.feed([header(MASK, 0, 2)] + packet(CLEAR)) == []
    assert model.feed([0] + packet(CLEAR))[0].status & ST_UNCONFIGURED


def test_reset_leaves_head_hunting():
    model = ScanModel(num_nodes=2, chain_len=4)
    configs = [normal(4, 4), normal(2, 4)]
    alias = header(MASK, 0, 40)
    # the first word after reset has a bad CRC-8, and the hunt's drop is taken as counted
    assert model.feed([alias ^ 1]) == []
    assert model.counters == [0] * 6 and model.hunting and not model.configured and model.resync
    # a word that reads as a MASK header is dropped as one word, so the CONFIG behind it is taken
    returned = model.feed([alias] + model.config_packet(configs))
    assert model.counters == [0, 0, 0, 0, 1, 0]
    assert len(returned) == 1 and returned[0].status == ST_COMMIT | ST_DROPPED
    assert not model.hunting and model.configured and not model.resync
    # the hunt ended at the CONFIG, so the next bad CRC-8 counts
    model.feed([alias ^ 1])
    assert model.counters[DROP_HDR_CRC] == 1
    # a STATUS straight after reset is taken and ends the hunt; the MASK behind it is then skipped by its
    # length, CLEAR included
    model.reset()
    assert model.feed(packet(STATUS, 0, [0, 0]))[0].status == ST_COMMIT | ST_UNCONFIGURED
    assert model.feed([header(MASK, 0, 2)] + packet(CLEAR)) == []
    assert model.counters == [0, 0, 0, 0, 1, 0] and not model.hunting


def compare_pending_model():
    """One compare node with one output, observing chain 0 only, after pattern 0; the shifts of the next
    pattern unload 0 and then 1 from chain 0."""
    model = single_node_model(compare(1, 0, 2))
    model.feed(model.mask_packet([1]))
    model.feed(model.pattern_packet({0: [0b100, 0b100]}))
    model.cores[0].cells[2] = 1
    # slot bits: stimulus, expected, mask; both compares of pattern 0 expect 0
    model.feed(model.pattern_packet({0: [0b100, 0b100]}))
    return model


def test_status_clear_without_commit_keep_pending():
    for opcode in (STATUS, CLEAR):
        model = compare_pending_model()
        words = packet(STATUS, 0, [0, 0]) if opcode == STATUS else packet(CLEAR)
        words[-1] ^= 1
        returned = model.feed(words)
        assert returned[0].status & ST_CRC_ERR and not returned[0].status & ST_COMMIT
        assert model.counters[DROP_PAYLOAD_CRC] == 1
        assert [entry.shift for entry in model.nodes[0].pending] == [0, 1]
        # the FLUSH compares shift 1 of pattern 1, which unloaded 1 against an expected 0
        model.feed(model.flush_packet({0: [0b100, 0b100]}))
        assert model.nodes[0].status_word() == (1 << 31) | (1 << 16) | 1
        # a CLEAR without COMMIT leaves the sticky fail
        words = packet(CLEAR)
        words[-1] ^= 1
        model.feed(words)
        assert model.feed(packet(STATUS, 0, [0, 0]))[0].words[1] == (1 << 31) | (1 << 16) | 1
    # a MASK without COMMIT still drops them
    model = compare_pending_model()
    words = model.mask_packet([1])
    words[-1] ^= 1
    model.feed(words)
    assert list(model.nodes[0].pending) == [None] * LAG
    model.feed(model.flush_packet({0: [0b100, 0b100]}))
    assert not model.nodes[0].fail


def test_resync_skips_hunt_found_header_by_length():
    model = ScanModel(num_nodes=2, chain_len=4)
    configs = [normal(16, 8), normal(16, 8)]
    model.feed(model.config_packet(configs))
    geometry = model.geometry
    assert (geometry.pattern_words, geometry.mask_words, geometry.flush_words) == (8, 4, 2)
    rng = random.Random(9)
    inner = packet(CLEAR)
    pattern = packet(PATTERN, 0, [0, 0] + inner + [rng.getrandbits(32) for _ in range(4)])
    mask = packet(MASK, 0, [0] + inner + [0])
    # a stray FLUSH of the wrong length starts a hunt in resync, and the hunt finds a PATTERN of the right
    # length at once: it is skipped by that length, so the CLEAR inside is not taken
    model.feed([header(FLUSH, 0, 3)])
    assert model.hunting and model.resync and model.configured
    assert model.feed(pattern) == []
    assert model.counters == [0, 1, 0, 0, 0, 1]
    assert not model.hunting and model.resync and model.configured
    # the same for a MASK found by a hunt after a wrong MASK length
    model.feed([header(MASK, 0, 5)])
    assert model.feed(mask) == []
    assert model.counters == [0, 2, 0, 0, 0, 2] and model.configured
    # a FLUSH outside a hunt is skipped too, and a discard-unload PATTERN ends resync
    assert model.feed(packet(FLUSH, 0, [0, 0])) == []
    assert model.counters[DROP_RESYNC] == 3
    assert model.feed(model.random_pattern(rng, FLAG_DISCARD))[0].status == ST_COMMIT | ST_DROPPED
    assert not model.resync


def test_unknown_compare_without_commit():
    # the cores are never loaded, so every response bit is unknown
    cfg = compare(1, 0, 2)
    model = ScanModel(num_nodes=2, chain_len=4)
    model.feed(model.config_packet([cfg, DISABLED]))
    model.feed(model.pattern_packet({0: [0, 0]}))
    flush = model.flush_packet({0: [0b110, 0b110]})
    broken = list(flush)
    broken[-1] ^= 1
    assert model.feed(broken)[0].status & ST_CRC_ERR
    assert not model.nodes[0].fail and model.resync
    model.feed(model.config_packet([cfg, DISABLED]))
    model.feed(model.pattern_packet({0: [0, 0]}))
    with pytest.raises(ModelError):
        model.feed(flush)


def test_capture_flag_and_discard():
    cfg = normal(8, 4, warmup=2)
    model = single_node_model(cfg)
    rng = random.Random(17)
    before = [list(core.cells) for core in model.cores]
    model.feed(model.random_pattern(rng, FLAG_CAPTURE))
    assert model.cores[1].cells != before[1]
    out = model.feed(model.random_pattern(rng, FLAG_DISCARD))[0]
    assert unpack_words(out.words[1:-1]) == 0
    assert list(model.nodes[0].pending) == [None] * LAG


def test_x_source_response_unknown():
    model = single_node_model(normal(8, 16), chain_len=16)
    model.feed(model.random_pattern(random.Random(1), FLAG_CAPTURE))
    out = model.feed(model.random_pattern(random.Random(2)))[0]
    assert any(out.unknown)
    core = Core(0, 16)
    core.load(0)
    core.capture()
    assert bin(core.unknown[2]).count("1") + bin(core.unknown[7]).count("1") == 2


if __name__ == "__main__":
    pytest.main([__file__, "-q"])
