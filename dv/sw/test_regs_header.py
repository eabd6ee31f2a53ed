"""Check the C register header against the register definitions of the RTL."""

import pathlib
import re
import subprocess
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from rtl_constants import sv_constants  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parents[2]
HEADER = ROOT / "sw" / "vae_regs.h"
CFG_PKG = ROOT / "rtl" / "cfg" / "vae_cfg_pkg.sv"
VAE_PKG = ROOT / "rtl" / "common" / "vae_pkg.sv"

# header name -> RTL offset name, for the plain registers
PLAIN = {
    "VAE_ID": "OFFSET_ID", "VAE_PARAMS": "OFFSET_PARAMS", "VAE_CTRL": "OFFSET_CTRL",
    "VAE_SWAP_CMD": "OFFSET_SWAP_CMD", "VAE_SWAP_STATUS": "OFFSET_SWAP_STATUS",
    "VAE_STATUS": "OFFSET_STATUS", "VAE_IRQ_STATUS": "OFFSET_IRQ_STATUS",
    "VAE_IRQ_ENABLE": "OFFSET_IRQ_ENABLE", "VAE_WERR_INFO": "OFFSET_WERR_INFO",
    "VAE_G_LATENCY": "OFFSET_G_LATENCY", "VAE_G_BCR": "OFFSET_G_BCR", "VAE_G_LINK": "OFFSET_G_LINK",
    "VAE_A_LATENCY": "OFFSET_A_LATENCY", "VAE_A_BCR": "OFFSET_A_BCR", "VAE_A_LINK": "OFFSET_A_LINK",
    "VAE_A_OUT_LATENCY": "OFFSET_A_OUT_LATENCY",
    "VAE_MOD_MODE": "OFFSET_MODE", "VAE_MOD_QUOTA": "OFFSET_QUOTA",
    "VAE_MOD_A_MODE": "OFFSET_A_MODE", "VAE_MOD_A_QUOTA": "OFFSET_A_QUOTA",
    "VAE_MOD_A_OUT_MODE": "OFFSET_A_OUT_MODE", "VAE_MOD_CNT_LOCK_LOSS": "OFFSET_LOCK_LOSS",
}
GLOBAL_COUNTERS = {
    "VAE_CNT_SEU": "GCTR_SEU", "VAE_CNT_WERR_CORR": "GCTR_WERR_CORR",
    "VAE_CNT_WERR_UNCORR": "GCTR_WERR_UNCORR", "VAE_CNT_SCRUB_FIX": "GCTR_SCRUB_FIX",
    "VAE_CNT_SCRUB_PASS": "GCTR_SCRUB_PASS", "VAE_CNT_WATCHDOG": "GCTR_WATCHDOG",
    "VAE_CNT_STROBE_ERR": "GCTR_STROBE_ERR", "VAE_CNT_SWAP_REFUSED": "GCTR_SWAP_REFUSED",
    "VAE_CNT_FIXED_DISCARD": "GCTR_FIXED_DISCARD",
}
MODULE_COUNTERS = {
    "VAE_MOD_CNT_SEU": "CTR_SEU", "VAE_MOD_CNT_CRC_ERR": "CTR_CRC",
    "VAE_MOD_CNT_TRUNC": "CTR_TRUNC", "VAE_MOD_CNT_BX_MISMATCH": "CTR_BX_MISMATCH",
}
IRQ_BITS = {
    "VAE_IRQ_WATCHDOG": "IRQ_WATCHDOG", "VAE_IRQ_STROBE": "IRQ_STROBE", "VAE_IRQ_WERR": "IRQ_WERR",
    "VAE_IRQ_SWAP_REFUSED": "IRQ_SWAP_REFUSED", "VAE_IRQ_SEU": "IRQ_SEU",
}


def header_value(name, argument=0):
    """Evaluate a define of the header with the C compiler."""
    call = f"{name}({argument})" if argument is not None else name
    source = f'#include "{HEADER}"\n#include <stdio.h>\nint main(void) {{ printf("%u", (unsigned)({call})); return 0; }}\n'
    build = ROOT / "build" / "sw"
    build.mkdir(parents=True, exist_ok=True)
    program = build / f"probe_{name}"
    subprocess.run(["cc", "-x", "c", "-std=c99", "-Wall", "-Werror", "-o", str(program), "-"],
                   input=source.encode(), check=True)
    return int(subprocess.run([str(program)], capture_output=True, check=True).stdout)


def header_defines():
    defines = {}
    for name, value in re.findall(r"#define\s+(\w+)\s+(0x[0-9A-Fa-f]+)u", HEADER.read_text()):
        defines[name] = int(value, 16)
    return defines


def test_plain_offsets_match_rtl():
    rtl = sv_constants(CFG_PKG)
    header = header_defines()
    for name, offset in PLAIN.items():
        assert header[name] & 0xFF == rtl[offset], name


def test_counters_match_rtl():
    cfg = sv_constants(CFG_PKG)
    pkg = sv_constants(VAE_PKG)
    header = header_defines()
    for name, index in GLOBAL_COUNTERS.items():
        assert header[name] == cfg["OFFSET_GLOBAL_COUNTER"] + 4 * pkg[index], name
    for name, index in MODULE_COUNTERS.items():
        assert header[name] == cfg["OFFSET_MODULE_COUNTER"] + 4 * pkg[index], name


def test_irq_bits_match_rtl():
    pkg = sv_constants(VAE_PKG)
    for name, bit in IRQ_BITS.items():
        assert header_value(name, None) == 1 << pkg[bit], name
    for module in range(3):
        assert header_value("VAE_IRQ_TRUNC", module) == 1 << (pkg["IRQ_TRUNC"] + module)
        assert header_value("VAE_IRQ_LOCK_LOSS", module) == 1 << (pkg["IRQ_LOCK_LOSS"] + module)
        assert header_value("VAE_IRQ_CRC", module) == 1 << (pkg["IRQ_CRC"] + module)
        assert header_value("VAE_IRQ_MISALIGNED", module) == 1 << (pkg["IRQ_MISALIGNED"] + module)


def test_pages_and_windows():
    cfg = sv_constants(CFG_PKG)
    pkg = sv_constants(VAE_PKG)
    assert header_value("VAE_ID_VALUE", None) == cfg["ID_VALUE"]
    assert header_value("VAE_BANK_WORDS", None) == pkg["BANK_WORDS"]
    # the APB decode takes the region from address bits 11:10 and the page from bits 9:8
    assert header_value("VAE_SHADOW_BANK", 0) >> 10 == cfg["REGION_SHADOW"]
    assert header_value("VAE_ACTIVE_BANK", 0) >> 10 == cfg["REGION_ACTIVE"]
    for module in range(3):
        assert header_value("VAE_MOD_BASE", module) >> 8 == module + 1
    assert header_value("VAE_MOD_CAL", 0) == cfg["OFFSET_CAL"]
    assert header_value("VAE_MOD_A_CAL", 0) == cfg["OFFSET_A_CAL"]
