#!/usr/bin/env python3
# ============================================================================
# check_numpy.py  Double-precision model path against NumPy's solver
# ============================================================================
"""Builds the model check program, dumps each stored case through the model's
double-precision path and recomputes it with numpy.linalg.solve."""

import os
import subprocess
import sys
import tempfile

try:
    import numpy as np
except ImportError as error:
    print(f"FAIL check_numpy: NumPy cannot be imported by {sys.executable} ({error})")
    sys.exit(1)

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
SOURCES = [
    "dv/model/nkr_model_check.c",
    "dv/model/nkr_model.c",
    "dv/model/nkr_model_inv.c",
    "dv/model/nkr_model_ref.c",
    "dv/model/nkr_model_gen.c",
]
CASES = os.path.join(ROOT, "dv", "tests", "cases", "numpy_cases.txt")
TOLERANCE = 1e-9


class CheckError(Exception):
    pass


def build(out_dir):
    exe = os.path.join(out_dir, "nkr_model_check")
    cc = os.environ.get("CC", "cc")
    cmd = [cc, "-O2", "-o", exe] + [os.path.join(ROOT, s) for s in SOURCES] + ["-lm"]
    try:
        done = subprocess.run(cmd, capture_output=True, text=True)
    except OSError as error:
        raise CheckError(f"compiler {cc} cannot be started ({error})") from error
    if done.returncode != 0:
        full = " (no space left on device)" if "No space left" in done.stderr else ""
        raise CheckError(f"model build in {out_dir} failed{full}, exit code {done.returncode}\n"
                         + done.stderr.strip())
    return exe


def dump(exe, name, args):
    done = subprocess.run([exe, "dump"] + args, capture_output=True, text=True)
    if done.returncode != 0:
        raise CheckError(f"case {name}: model dump failed, exit code {done.returncode}\n"
                         + done.stderr.strip())
    case = parse(done.stdout)
    missing = [k for k in ("antennas", "k", "l", "zf", "nsc", "floor", "sigma2", "sinr", "bias")
               if k not in case]
    if missing or not case["pilots"] or len(case["x"]) != len(case["data"]) or not case["x"]:
        raise CheckError(f"case {name}: model dump incomplete (missing {' '.join(missing) or 'lines'})")
    return case


def parse(text):
    case = {"pilots": [], "data": [], "x": []}
    for line in text.splitlines():
        f = line.split()
        if not f:
            continue
        if f[0] == "case":
            kv = dict(zip(f[1::2], f[2::2]))
            case.update({k: float(v) if "." in v or "e" in v else int(v) for k, v in kv.items()})
        elif f[0] == "pilot":
            p = float(f[2]) + 1j * float(f[3])
            y = np.array([float(a) + 1j * float(b) for a, b in zip(f[4::2], f[5::2])])
            case["pilots"].append((int(f[1]), p, y))
        elif f[0] == "data":
            case["data"].append(np.array([float(a) + 1j * float(b) for a, b in zip(f[2::2], f[3::2])]))
        elif f[0] == "x":
            case["x"].append(np.array([float(a) + 1j * float(b) for a, b in zip(f[2::2], f[3::2])]))
        elif f[0] in ("sinr", "bias"):
            case[f[0]] = np.array([float(v) for v in f[1:]])
        elif f[0] == "sigma2":
            case["sigma2"] = float(f[1])
    return case


def reference(case):
    ant, k, cover, zf = case["antennas"], case["k"], case["l"], case["zf"]
    nsc = case["nsc"]
    groups = -(-k // cover)
    sums = np.zeros((ant, k), dtype=complex)
    energy = 0.0

    # Least-squares despreading with the Walsh covers
    for sc, p, y in case["pilots"]:
        z = np.conj(p) * y
        energy += np.sum(np.abs(z) ** 2)
        block, i = divmod(sc, cover)
        group = block % groups
        for c in range(cover):
            layer = group * cover + c
            if layer >= k:
                break
            w = -1.0 if bin(c & i).count("1") % 2 else 1.0
            sums[:, layer] += w * z
    blocks = np.bincount(np.arange(nsc // cover) % groups, minlength=groups)
    count = np.array([cover * blocks[layer // cover] for layer in range(k)], dtype=float)
    h = sums / count
    resid = energy - np.sum(np.abs(sums) ** 2 / count)
    dof = ant * (nsc - k)
    sigma2 = max(resid / dof, case["floor"]) if dof > 0 else case["floor"]

    # Regularized MMSE or ZF
    gram = h.conj().T @ h
    a = gram if zf else gram + sigma2 * np.eye(k)
    w = np.linalg.solve(a, h.conj().T)
    inv_diag = np.real(np.diag(np.linalg.solve(a, np.eye(k))))
    bias = np.ones(k) if zf else np.real(np.diag(w @ h))
    sinr = 1.0 / (sigma2 * inv_diag) if zf else 1.0 / (sigma2 * inv_diag) - 1.0
    xs = [(w @ y) / bias for y in case["data"]]
    return sigma2, xs, sinr, bias


def relative(a, b):
    a, b = np.asarray(a), np.asarray(b)
    return float(np.max(np.abs(a - b)) / max(np.max(np.abs(b)), 1e-300))


def run():
    cases = []
    with open(CASES) as handle:
        for line in handle:
            line = line.split("#")[0].strip()
            if line:
                cases.append(line.split())
    if not cases:
        print("FAIL check_numpy: no case in", CASES)
        return 1

    failed = 0
    with tempfile.TemporaryDirectory(prefix="check_numpy.") as tmp:
        exe = build(tmp)
        for name, *args in cases:
            case = dump(exe, name, args)
            sigma2, xs, sinr, bias = reference(case)
            errors = {
                "sigma2": relative(case["sigma2"], sigma2),
                "x": max(relative(x, r) for x, r in zip(case["x"], xs)),
                "sinr": relative(case["sinr"], sinr),
                "bias": relative(case["bias"], bias),
            }
            worst = max(errors.values())
            status = "ok" if worst <= TOLERANCE else "MISMATCH"
            if worst > TOLERANCE:
                failed += 1
            print(f"{name:22s} " + " ".join(f"{k} {v:.1e}" for k, v in errors.items()) + f"  {status}")

    if failed:
        print(f"FAIL check_numpy: {failed} of {len(cases)} cases beyond {TOLERANCE:g}")
        return 1
    print(f"PASS check_numpy: {len(cases)} cases within {TOLERANCE:g}")
    return 0


# Every failure ends in one FAIL line with its cause, a full disk included,
# so that the last line of the log names it
def main():
    try:
        return run()
    except CheckError as error:
        cause, _, detail = str(error).partition("\n")
        if detail:
            print(detail)
        print(f"FAIL check_numpy: {cause}")
    except OSError as error:
        print(f"FAIL check_numpy: {error.strerror or error} ({error.filename or 'temporary folder'})")
    except Exception as error:
        print(f"FAIL check_numpy: {type(error).__name__}: {error}")
    return 1


if __name__ == "__main__":
    sys.exit(main())
