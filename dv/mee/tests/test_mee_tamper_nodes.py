# Bit flips in DRAM: a node of each internal level

import cocotb

from model.geometry import tree_levels
from tampering import PAGES, named_test
from test_mee_tamper import flip_node

for _level in range(1, tree_levels(PAGES) + 1):
    _name = f"test_flip_node_level_{_level}"
    globals()[_name] = cocotb.test()(named_test(_name, flip_node, level=_level))
test_flip_node_without_fail_lock = cocotb.test()(named_test("test_flip_node_without_fail_lock", flip_node, level=1,
                                                            fail_lock=False))
