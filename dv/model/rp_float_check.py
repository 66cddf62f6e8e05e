#!/usr/bin/env python3
import argparse
import ctypes
import pathlib
import subprocess
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
CELLS = 64
CELL_MAX = 1023
ACC_BITS = 24


# NETWORK FILE
def tokens(path):
    for line in pathlib.Path(path).read_text().splitlines():
        if line.lstrip().startswith("#"):
            continue
        yield from line.split()


def take(stream, key, count):
    found = next(stream)
    if found != key:
        raise ValueError(f"expected {key}, found {found}")
    return np.array([int(next(stream)) for _ in range(count)], dtype=np.int64)


def conv_matrix(kernel, in_ch, in_h, in_w, out_ch):
    out_h = (in_h - 1) // 2 + 1
    out_w = (in_w - 1) // 2 + 1
    kernel = kernel.reshape(out_ch, in_ch, 3, 3)
    matrix = np.zeros((out_ch, out_h, out_w, in_ch, in_h, in_w))
    for oy in range(out_h):
        for ox in range(out_w):
            for ky in range(3):
                for kx in range(3):
                    y = 2 * oy - 1 + ky
                    x = 2 * ox - 1 + kx
                    if 0 <= y < in_h and 0 <= x < in_w:
                        matrix[:, oy, ox, :, y, x] = kernel[:, :, ky, kx]
    return matrix.reshape(out_ch * out_h * out_w, in_ch * in_h * in_w)


def read_net(path):
    stream = tokens(path)
    net = {"gain": take(stream, "gain", CELLS), "mask": take(stream, "mask", CELLS), "layers": []}
    for word in stream:
        if word != "layer":
            raise ValueError(f"expected layer, found {word}")
        kind = next(stream)
        if kind == "dense":
            inputs, outputs = int(next(stream)), int(next(stream))
            weights = take(stream, "weights", inputs * outputs).reshape(outputs, inputs).astype(float)
        elif kind == "conv3x3s2":
            in_ch, in_h, in_w, out_ch = (int(next(stream)) for _ in range(4))
            kernel = take(stream, "weights", out_ch * in_ch * 9)
            weights = conv_matrix(kernel, in_ch, in_h, in_w, out_ch)
            outputs = weights.shape[0]
        else:
            raise ValueError(f"unknown layer kind {kind}")
        net["layers"].append({
            "weights": weights,
            "mult": take(stream, "mult", outputs).astype(float),
            "shift": take(stream, "shift", outputs).astype(float),
            "relu": take(stream, "relu", outputs),
        })
    return net


# REFERENCE MODEL
def load_model(lib_path):
    lib_path = pathlib.Path(lib_path)
    if not lib_path.exists():
        lib_path.parent.mkdir(parents=True, exist_ok=True)
        source = ROOT / "dv/model/rp_model.c"
        subprocess.run(["gcc", "-O2", "-shared", "-fPIC", "-o", str(lib_path), str(source)], check=True)
    lib = ctypes.CDLL(str(lib_path))
    lib.rp_model_load.argtypes = [ctypes.c_char_p]
    lib.rp_model_frame.argtypes = [ctypes.POINTER(ctypes.c_int), ctypes.POINTER(ctypes.c_int)]
    lib.rp_model_rounded.restype = ctypes.c_longlong
    return lib


def wrap24(value):
    value = np.mod(value, 1 << ACC_BITS)
    return np.where(value >= 1 << (ACC_BITS - 1), value - (1 << ACC_BITS), value)


def main():
    parser = argparse.ArgumentParser(description="Float evaluation of the integer reference model")
    parser.add_argument("net")
    parser.add_argument("--frames", type=int, default=200)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--lib", default=str(ROOT / "build/top/librp_model.so"))
    args = parser.parse_args()

    net = read_net(args.net)
    model = load_model(args.lib)
    if model.rp_model_load(args.net.encode()) != 0:
        print(f"FAIL: model cannot load {args.net}")
        return 1
    if model.rp_model_layers() != len(net["layers"]):
        print("FAIL: model and float reader disagree on the layer count")
        return 1

    rng = np.random.default_rng(args.seed)
    passed = failed = 0
    worst = 0.0
    cells = (ctypes.c_int * CELLS)()
    latents = (ctypes.c_int * 16)()

    for frame in range(args.frames):
        values = rng.integers(0, CELL_MAX + 1, CELLS)
        for i, value in enumerate(values):
            cells[i] = int(value)
        model.rp_model_frame(cells, latents)

        # Gain stage in floating point
        act = np.floor(values * net["gain"] / 256.0 + 0.5)
        act = np.where(net["mask"] == 1, 0.0, np.minimum(act, 255.0))
        seen = np.array([model.rp_model_activation(0, i) for i in range(CELLS)], dtype=float)
        bad = np.flatnonzero(seen != act)
        passed += CELLS - bad.size
        failed += bad.size
        for i in bad[:4]:
            print(f"frame {frame} cell {i}: activation {seen[i]:.0f}, float {act[i]:.0f}")

        for index, layer in enumerate(net["layers"]):
            outputs = layer["weights"].shape[0]
            inputs = np.array([model.rp_model_activation(index, i) for i in range(layer["weights"].shape[1])], dtype=float)
            acc = np.array([model.rp_model_acc(index, o) for o in range(outputs)], dtype=float)
            rounded = np.array([model.rp_model_rounded(index, o) for o in range(outputs)], dtype=float)
            out = np.array([model.rp_model_output(index, o) for o in range(outputs)], dtype=float)

            acc_float = wrap24(layer["weights"] @ inputs)
            exact = acc * layer["mult"] / np.exp2(layer["shift"])
            error = np.abs(rounded - exact)
            low = np.where(layer["relu"] == 1, 0.0, -128.0)
            high = np.where(layer["relu"] == 1, 255.0, 127.0)
            saturated = np.clip(rounded, low, high)

            ok = (acc == acc_float) & (error <= 0.5) & (out == saturated)
            worst = max(worst, float(error.max()))
            passed += int(ok.sum())
            failed += int((~ok).sum())
            for o in np.flatnonzero(~ok)[:4]:
                print(f"frame {frame} layer {index} channel {o}: acc {acc[o]:.0f} (float {acc_float[o]:.0f}), "
                      f"y {rounded[o]:.0f} (float {exact[o]:.4f}), out {out[o]:.0f}")

        final = np.array([latents[n] for n in range(16)])
        last = np.array([model.rp_model_output(len(net["layers"]) - 1, n) for n in range(16)]) & 0xFF
        if not np.array_equal(final, last):
            failed += 1
            print(f"frame {frame}: latents differ from the last layer output")
        else:
            passed += 1

    print(f"worst rounding error {worst:.4f}")
    print(f"{passed} passed, {failed} failed")
    print("PASS" if failed == 0 else "FAIL")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
