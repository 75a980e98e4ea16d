# Scan delivery in the build without on-chip compare
import random

import cocotb

from fr_pads import ScanBench, run_cocotb
from fr_scan_stimulus import compare_configs, random_configs, x_free_masks
from model.fr_scan_model import DROP_CFG_REJECT, FLAG_CAPTURE, STATUS, packet


@cocotb.test()
async def test_compare_config_rejected(dut):
    bench = ScanBench(dut, has_compare=False)
    await bench.start()
    rng = random.Random(61)
    model = bench.model
    bench.submit(model.config_packet(compare_configs(rng, bench.num_nodes)))
    await bench.quiet()
    assert model.counters[DROP_CFG_REJECT] == 1 and not model.configured
    bench.submit(packet(STATUS, 0, [0] * bench.num_nodes))
    await bench.quiet()
    bench.submit(model.config_packet(random_configs(rng, bench.num_nodes, shifts=16)))
    bench.submit(model.mask_packet(x_free_masks(model)))
    for _ in range(3):
        bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    bench.submit(model.flush_packet())
    await bench.quiet()
    bench.check_cores()
    bench.check_timing()


# on the 16-node build that the no-compare efficiency seeds use, so CI builds it once
def test_scan_nocmp():
    run_cocotb("test_scan_nocmp", "tb_nocmp_n16", num_nodes=16, build="nocmp")
