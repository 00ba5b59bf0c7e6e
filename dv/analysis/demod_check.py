#!/usr/bin/env python3
import sys

import numpy as np

# The model runs the same double-precision formula, so only summation order separates it
# from this one. The design is held to the specification's 2^-14 of full scale.
MODEL_BOUND = 1e-9
DESIGN_BOUND = 2.0**-14


def read_windows(path):
    windows = []
    ended = None
    with open(path) as dump:
        for line in dump:
            words = line.split()
            if not words:
                continue
            if words[0] == "window":
                window = {"label": " ".join(words[3:]), "beats": int(words[1]), "full_scale": float(words[2]),
                          "tones": {}, "valid": [], "samples": [], "weights": {}}
                windows.append(window)
            elif words[0] == "tone":
                q = int(words[1])
                window["tones"][q] = {
                    "ftw": int(words[2]), "phase": int(words[3]),
                    "model": complex(float(words[4]), float(words[5])),
                    "design": complex(int(words[6]), int(words[7])),
                }
                window["weights"][q] = np.zeros(window["beats"], dtype=complex)
            elif words[0] == "beat":
                window["valid"].append(int(words[2]))
                window["samples"].append([int(x) for x in words[3:9]])
            elif words[0] == "weight":
                q, n = int(words[1]), int(words[2])
                window["weights"][q][n] = complex(int(words[3]), int(words[4]))
            elif words[0] == "end":
                ended = words[1]
    if ended != "PASSED" or not windows:
        raise ValueError(f"{path}: dump incomplete or written by a failing run")
    for window in windows:
        if len(window["samples"]) != window["beats"]:
            raise ValueError(f"window {window['label']}: {len(window['samples'])} beats dumped")
    return windows


# DEMODULATION
# Lane k of beat n has phase PH + (6n + k) FTW modulo 2^32. With W_n = (wi + j wq) / 2^15 the
# readout in accumulator units is 2^15 sum_n W_n sum_k x e^(-j theta).
def integrate(window, tone, weights):
    beats = window["beats"]
    samples = np.array(window["samples"], dtype=float)
    samples[np.array(window["valid"]) == 0, :] = 0.0
    index = 6 * np.arange(beats, dtype=np.uint64)[:, None] + np.arange(6, dtype=np.uint64)[None, :]
    phase = (np.uint64(tone["phase"]) + index * np.uint64(tone["ftw"])) % np.uint64(2**32)
    theta = 2.0 * np.pi * phase.astype(float) / 2.0**32
    mixed = np.sum(samples * np.exp(-1j * theta), axis=1)
    return np.sum(weights * mixed)


def main():
    if len(sys.argv) != 2:
        print("usage: demod_check.py DEMOD_DUMP")
        return 2
    windows = read_windows(sys.argv[1])
    model_worst = 0.0
    design_worst = 0.0
    failures = 0
    for window in windows:
        full_scale = window["full_scale"]
        for q, tone in sorted(window["tones"].items()):
            value = integrate(window, tone, window["weights"][q])
            for name, other in (("model", tone["model"]), ("design", tone["design"])):
                error = max(abs(other.real - value.real), abs(other.imag - value.imag)) / full_scale
                bound = MODEL_BOUND if name == "model" else DESIGN_BOUND
                if name == "model":
                    model_worst = max(model_worst, error)
                else:
                    design_worst = max(design_worst, error)
                if error > bound:
                    failures += 1
                    print(f"window {window['label']} tone {q}: {name} {other:.1f}, NumPy {value:.1f}, "
                          f"error {error:.3g} FS")
        print(f"window {window['label']}: {window['beats']} beats, {len(window['tones'])} tones, "
              f"{sum(v == 0 for v in window['valid'])} missing beats")
    print(f"{len(windows)} windows: model within {model_worst:.3g} FS of NumPy, "
          f"design within {design_worst:.3g} FS (bound {DESIGN_BOUND:.3g})")
    if failures == 0:
        print("TEST PASSED: demod_check")
        return 0
    print(f"TEST FAILED: demod_check with {failures} values out of bounds")
    return 1


if __name__ == "__main__":
    sys.exit(main())
