#!/usr/bin/env python3
"""Synthetic electromagnetic showers on the 6 x 8 cell grid, and the encoder weight set used by the tests."""

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import vae_model as vm  # noqa: E402

WEIGHTS_PATH = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases", "enc_weights.json")
ROWS, COLUMNS = 6, 8
LIN_MAX = int(vm.LIN_TABLE[-1])
CAL_SHIFT = 7


def lin_to_code(lin):
    """Inverse of the decode rule, rounded down to the lower bin edge."""
    lin = np.clip(np.asarray(lin, dtype=np.int64), 0, LIN_MAX)
    return np.searchsorted(vm.LIN_TABLE, lin, side="right") - 1


def shower_energies(rng, count):
    """Linear cell energies (count, 48) of showers with a Gaussian core and an exponential halo."""
    rows, columns = np.mgrid[0:ROWS, 0:COLUMNS]
    rows = rows.reshape(1, 48) + 0.5
    columns = columns.reshape(1, 48) + 0.5
    centre_row = rng.uniform(0.5, ROWS - 0.5, (count, 1))
    centre_column = rng.uniform(0.5, COLUMNS - 0.5, (count, 1))
    energy = 10.0 ** rng.uniform(1.0, 4.0, (count, 1))
    width = rng.uniform(0.35, 1.2, (count, 1))
    core_share = rng.uniform(0.6, 0.95, (count, 1))
    distance2 = (rows - centre_row) ** 2 + (columns - centre_column) ** 2

    core = np.exp(-distance2 / (2 * width ** 2))
    halo = np.exp(-np.sqrt(distance2) / (2.5 * width))
    profile = core_share * core / core.sum(1, keepdims=True) + (1 - core_share) * halo / halo.sum(1, keepdims=True)
    noise = rng.normal(0.0, 1.5, (count, 48))
    return np.maximum(0.0, energy * profile + noise)


def shower_codes(rng, count):
    return lin_to_code(np.floor(shower_energies(rng, count)))


def random_codes(rng, count):
    return rng.integers(0, 128, (count, 48))


def shower_cells(rng, count, cal=None):
    """Calibrated cells of showers, with the reset calibration (128, shift 7) unless given."""
    codes = shower_codes(rng, count)
    cal = np.full(48, 128) if cal is None else cal
    return codes, vm.calibrate(codes, cal, CAL_SHIFT)


# WEIGHT SET
def design_weights(seed=2024, count=4000):
    """Random kernels with shifts and biases fitted so that latents spread over the range."""
    rng = np.random.default_rng(seed)
    _, cells = shower_cells(rng, count)
    wc = np.clip(np.round(rng.normal(0, 9, (4, 3, 3))), -32, 31).astype(np.int64)
    wc[:, 1, 1] = np.abs(wc[:, 1, 1]) + 8
    weights = {"wc": wc, "bc": np.zeros(4, dtype=np.int64), "wd": np.zeros((16, 48), dtype=np.int64),
               "bd": np.zeros(16, dtype=np.int64), "sc": 0, "sd": 0}

    # conv shift and bias
    acc = vm.conv_acc(cells, weights)
    weights["bc"] = np.clip(-np.round(np.percentile(acc.reshape(count, 4, 12), 20, axis=(0, 2))), -32768, 32767)
    weights["bc"] = weights["bc"].astype(np.int64)
    acc = vm.conv_acc(cells, weights)
    weights["sc"] = int(max(0, np.ceil(np.log2(np.percentile(np.maximum(acc, 0), 99.5) / 200.0))))
    act = np.minimum(255, (np.maximum(acc, 0) + vm.rounding(weights["sc"])) >> weights["sc"])

    # dense shift and bias
    weights["wd"] = np.clip(np.round(rng.normal(0, 10, (16, 48))), -32, 31).astype(np.int64)
    dense = act @ weights["wd"].T
    spread = np.std(dense, axis=0).mean()
    weights["sd"] = int(np.clip(np.round(np.log2(spread / 3.0)), 0, 15))
    weights["bd"] = np.clip(-np.round(np.median(dense, axis=0)), -32768, 32767).astype(np.int64)
    return weights


def save_weights(weights, path=WEIGHTS_PATH):
    data = {"wc": weights["wc"].tolist(), "bc": weights["bc"].tolist(), "wd": weights["wd"].tolist(),
            "bd": weights["bd"].tolist(), "sc": int(weights["sc"]), "sd": int(weights["sd"])}
    with open(path, "w") as handle:
        json.dump(data, handle, separators=(",", ":"))
        handle.write("\n")


def load_weights(path=WEIGHTS_PATH):
    with open(path) as handle:
        data = json.load(handle)
    return {"wc": np.array(data["wc"], dtype=np.int64), "bc": np.array(data["bc"], dtype=np.int64),
            "wd": np.array(data["wd"], dtype=np.int64), "bd": np.array(data["bd"], dtype=np.int64),
            "sc": data["sc"], "sd": data["sd"]}


# ACCURACY
def accuracy(weights, count=10000, seed=7):
    """Share of showers whose 16 integer latents are all within 1 LSB of the float network."""
    import float_encoder
    rng = np.random.default_rng(seed)
    _, cells = shower_cells(rng, count)
    integer = vm.encode_batch(cells, weights)
    real = float_encoder.encode(cells, weights)
    within = np.all(np.abs(integer - real) <= 1.0, axis=1)
    rails = np.mean((integer == -8) | (integer == 7))
    return float(within.mean()), float(rails), float(np.mean(np.abs(integer - real) <= 1.0))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--write-weights", action="store_true", help="fit the weight set and write it")
    parser.add_argument("--seed", type=int, default=2024)
    args = parser.parse_args()
    weights = design_weights(args.seed) if args.write_weights else load_weights()
    if args.write_weights:
        save_weights(weights)
    share, rails, latent_share = accuracy(weights)
    print("showers within 1 LSB: %.4f  latents within 1 LSB: %.5f  latents at the rails: %.4f  sc %d  sd %d"
          % (share, latent_share, rails, weights["sc"], weights["sd"]))


if __name__ == "__main__":
    main()
