# Stream builders shared by the scan tests
import copy

from model.fr_scan_model import (
    CHAIN_MASK, DISABLED, FLUSH, LAG, compare, field, normal, pack_bits, packet, unpack_words)


def random_configs(rng, num_nodes, widths=range(1, 17), shifts=None, warmup=None, enable=0.8, chain_len=16):
    configs = []
    for n in range(num_nodes):
        if rng.random() > enable and n:
            configs.append(DISABLED)
            continue
        width = rng.choice(list(widths))
        cfg = normal(width, shifts or rng.randint(1, 2 * chain_len),
                     warmup if warmup is not None else rng.randint(0, 3),
                     outputs_code=rng.randint(0, min(3, width.bit_length() - 1)))
        configs.append(cfg)
    return configs


def width_configs(num_nodes, widths, shifts=16, warmup=0):
    """One node per width, the rest disabled; width 0 disables a node."""
    configs = []
    for n in range(num_nodes):
        width = widths[n] if n < len(widths) else 0
        configs.append(normal(width, shifts, warmup) if width else DISABLED)
    return configs


def full_masks(model):
    return [CHAIN_MASK] * len(model.geometry.enabled)


def x_free_masks(model):
    """Masks that hide the chains with X sources of each enabled core."""
    masks = []
    for n in model.geometry.enabled:
        mask = CHAIN_MASK
        for chain, _ in model.cores[n].x_sources:
            mask &= ~(1 << chain)
        masks.append(mask)
    return masks


def with_expected(model, words, fail_at=None):
    """Fill the expected and mask fields of a compare PATTERN or FLUSH from a copy of the model.

    fail_at=(node, slot) flips one expected bit there to make a compare fail.
    """
    scratch = copy.deepcopy(model)
    out, unknown = scratch.apply_nodes(words, True)
    out = unpack_words(out)
    unknown = unpack_words(unknown)
    stream = unpack_words(words[1:-1])
    geometry = model.geometry
    frames = LAG if (words[0] >> 28) == FLUSH else geometry.frames
    for n in geometry.enabled:
        cfg = geometry.configs[n]
        if not cfg.compare:
            continue
        for k in range(frames):
            start = k * geometry.frame + geometry.prefix[n]
            response = field(out, start, cfg.outputs)
            care = ~field(unknown, start, cfg.outputs) & ((1 << cfg.outputs) - 1)
            if fail_at == (n, k):
                response ^= 1
                care |= 1
            expect_at = start + cfg.stimulus
            clear = ((1 << (2 * cfg.outputs)) - 1) << expect_at
            stream = (stream & ~clear) | (response << expect_at) | (care << (expect_at + cfg.outputs))
    payload = pack_bits(stream, (len(words) - 2) * 32)
    return packet(words[0] >> 28, (words[0] >> 24) & 0xF, payload)


def compare_configs(rng, num_nodes, shifts=16):
    configs = []
    for n in range(num_nodes):
        code = rng.randint(0, 2)
        stimulus = rng.randint(1, 16 - 2 * (1 << code))
        configs.append(compare(stimulus, code, shifts, warmup=rng.randint(0, 3)))
    return configs
