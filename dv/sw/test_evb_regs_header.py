"""Check the event buffer C register header against the register definitions of the RTL."""

import pathlib
import re
import subprocess
import sys

import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from rtl_constants import sv_constants  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parents[2]
HEADER = ROOT / "sw" / "vae_evb_regs.h"
CFG_PKG = ROOT / "rtl" / "evb" / "vae_evb_cfg_pkg.sv"
EVB_PKG = ROOT / "rtl" / "evb" / "vae_evb_pkg.sv"
VAE_PKG = ROOT / "rtl" / "common" / "vae_pkg.sv"

# header name -> RTL offset name
PLAIN = {
    "VAE_EVB_ID": "OFFSET_ID", "VAE_EVB_PARAMS": "OFFSET_PARAMS", "VAE_EVB_CTRL": "OFFSET_CTRL",
    "VAE_EVB_APPLY": "OFFSET_APPLY", "VAE_EVB_APPLY_STATUS": "OFFSET_APPLY_STATUS",
    "VAE_EVB_STATUS": "OFFSET_STATUS", "VAE_EVB_IRQ_STATUS": "OFFSET_IRQ_STATUS",
    "VAE_EVB_IRQ_ENABLE": "OFFSET_IRQ_ENABLE", "VAE_EVB_EVENT_COUNT": "OFFSET_EVENT_COUNT",
    "VAE_EVB_G_L1_LATENCY": "OFFSET_G_L1_LATENCY", "VAE_EVB_G_BCR": "OFFSET_G_BCR",
    "VAE_EVB_G_LINK": "OFFSET_G_LINK", "VAE_EVB_G_BUSY": "OFFSET_G_BUSY",
    "VAE_EVB_A_L1_LATENCY": "OFFSET_A_L1_LATENCY", "VAE_EVB_A_BCR": "OFFSET_A_BCR",
    "VAE_EVB_A_LINK": "OFFSET_A_LINK", "VAE_EVB_A_BUSY": "OFFSET_A_BUSY",
    "VAE_EVB_MOD_MODE": "OFFSET_MODE", "VAE_EVB_MOD_A_MODE": "OFFSET_A_MODE",
}
GLOBAL_COUNTERS = {
    "VAE_EVB_CNT_L1A": "ECTR_L1A", "VAE_EVB_CNT_MISS": "ECTR_MISS",
    "VAE_EVB_CNT_L1A_ERR": "ECTR_L1A_ERR", "VAE_EVB_CNT_RING_CORR": "ECTR_RING_CORR",
    "VAE_EVB_CNT_RING_UNCORR": "ECTR_RING_UNCORR", "VAE_EVB_CNT_STORE_CORR": "ECTR_STORE_CORR",
    "VAE_EVB_CNT_STORE_UNCORR": "ECTR_STORE_UNCORR", "VAE_EVB_CNT_SEU": "ECTR_SEU",
    "VAE_EVB_CNT_STROBE_ERR": "ECTR_STROBE_ERR", "VAE_EVB_CNT_RELOCK_CUT": "ECTR_RELOCK_CUT",
}
MODULE_COUNTERS = {
    "VAE_EVB_MOD_CNT_SEU": "EMCTR_SEU", "VAE_EVB_MOD_CNT_CRC_ERR": "EMCTR_CRC",
    "VAE_EVB_MOD_CNT_BX_MISMATCH": "EMCTR_BX_MISMATCH",
    "VAE_EVB_MOD_CNT_LOCK_LOSS": "EMCTR_LOCK_LOSS",
}
IRQ_BITS = {
    "VAE_EVB_IRQ_STROBE": "EIRQ_STROBE", "VAE_EVB_IRQ_L1A_ERR": "EIRQ_L1A_ERR",
    "VAE_EVB_IRQ_MISS": "EIRQ_MISS", "VAE_EVB_IRQ_RING_UNCORR": "EIRQ_RING_UNCORR",
    "VAE_EVB_IRQ_STORE_UNCORR": "EIRQ_STORE_UNCORR", "VAE_EVB_IRQ_SEU": "EIRQ_SEU",
}
MODULE_IRQ_BITS = {
    "VAE_EVB_IRQ_LOCK_LOSS": "EIRQ_LOCK_LOSS", "VAE_EVB_IRQ_CRC": "EIRQ_CRC",
    "VAE_EVB_IRQ_BX_MISMATCH": "EIRQ_BX_MISMATCH",
}
# header macro call -> expected value from the specification's register tables
FIELDS = {
    "VAE_EVB_MOD_BASE(0)": 0x100, "VAE_EVB_MOD_BASE(2)": 0x300,
    "VAE_EVB_MOD_THRESHOLD(11)": 0x6C, "VAE_EVB_MOD_A_THRESHOLD(11)": 0xEC,
    "VAE_EVB_CTRL_REALIGN(2)": 0x4, "VAE_EVB_CTRL_CLEAR": 0x100,
    "VAE_EVB_STATUS_RUN": 1 << 12, "VAE_EVB_STATUS_BUSY": 1 << 13,
    "VAE_EVB_STATUS_OCCUPANCY(0x00200000u)": 32, "VAE_EVB_PARAMS_EVENTS(0x2003u)": 32,
    "VAE_EVB_PARAMS_MODULES(0x2003u)": 3, "VAE_EVB_MODE_FIELD(2u, 6u)": 0x62,
    "VAE_EVB_LINK_FIELD(3u, 3u)": 0x33, "VAE_EVB_THRESHOLD_SHIFT(7u)": 24,
    "VAE_EVB_EVENT_NUMBER(0xFFFFFFFFu)": 0xFFFFFF,
}


@pytest.fixture(scope="module")
def header(tmp_path_factory):
    """Evaluate every define of the header, and the calls in FIELDS, with the C compiler."""
    text = HEADER.read_text()
    calls = [name for name in re.findall(r"#define\s+(VAE_EVB_\w+)[ \t]", text)
             if name != "VAE_EVB_REGS_H"]
    calls += [f"{name}({module})" for name in MODULE_IRQ_BITS for module in range(3)]
    calls += ["VAE_EVB_MOD_THRESHOLD(0)", "VAE_EVB_MOD_A_THRESHOLD(0)", *FIELDS]
    lines = "".join(f'  printf("%s=%u\\n", "{call}", (unsigned)({call}));\n' for call in calls)
    source = f'#include "{HEADER}"\n#include <stdio.h>\nint main(void) {{\n{lines}  return 0;\n}}\n'
    program = tmp_path_factory.mktemp("evb_regs") / "probe"
    subprocess.run(["cc", "-x", "c", "-std=c99", "-Wall", "-Werror", "-o", str(program), "-"],
                   input=source.encode(), check=True)
    output = subprocess.run([str(program)], capture_output=True, check=True, text=True).stdout
    return dict(line.split("=", 1) for line in output.splitlines())


def value(header, call):
    return int(header[call])


def test_plain_offsets_match_rtl(header):
    rtl = sv_constants(CFG_PKG)
    for name, offset in PLAIN.items():
        assert value(header, name) & 0xFF == rtl[offset], name


def test_counters_match_rtl(header):
    rtl = sv_constants(CFG_PKG, EVB_PKG)
    for name, index in GLOBAL_COUNTERS.items():
        assert value(header, name) == rtl["OFFSET_GLOBAL_COUNTER"] + 4 * rtl[index], name
    for name, index in MODULE_COUNTERS.items():
        assert value(header, name) == rtl["OFFSET_MODULE_COUNTER"] + 4 * rtl[index], name
    assert len(GLOBAL_COUNTERS) == rtl["EVB_GLOB_COUNTERS"]
    assert len(MODULE_COUNTERS) == rtl["EVB_MOD_COUNTERS"]


def test_irq_bits_match_rtl(header):
    rtl = sv_constants(EVB_PKG)
    for name, bit in IRQ_BITS.items():
        assert value(header, name) == 1 << rtl[bit], name
    for name, bit in MODULE_IRQ_BITS.items():
        for module in range(3):
            assert value(header, f"{name}({module})") == 1 << (rtl[bit] + module), name


def test_values_match_rtl(header):
    rtl = sv_constants(VAE_PKG, EVB_PKG, CFG_PKG)
    assert value(header, "VAE_EVB_ID_VALUE") == rtl["EVB_ID"]
    assert value(header, "VAE_EVB_L1_LATENCY_MIN") == rtl["L1_LAT_MIN"]
    assert value(header, "VAE_EVB_L1_LATENCY_MAX") == rtl["L1_LAT_MAX"]
    assert value(header, "VAE_EVB_DELAY_MAX") == rtl["DELAY_MAX"]
    assert value(header, "VAE_EVB_THRESHOLD_WORDS") == rtl["CELLS"] // 4
    assert value(header, "VAE_EVB_MOD_THRESHOLD(0)") == rtl["OFFSET_THRESHOLD"]
    assert value(header, "VAE_EVB_MOD_A_THRESHOLD(0)") == rtl["OFFSET_A_THRESHOLD"]


def test_fields(header):
    for call, want in FIELDS.items():
        assert value(header, call) == want, call
