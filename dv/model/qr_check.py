#!/usr/bin/env python3
"""Compare the model's sorted QR with a NumPy modified Gram-Schmidt on [H; sigma I]."""

import argparse
import json
import subprocess
import sys

import numpy as np

RANK_MIN = 64.0 / 2**22
A_LSB = 2.0**-11
Q_LSB = 2.0**-14


def next_error(err, r, k):
    """Working-component error after step k: one more rounding of half an LSB,
    plus the error of q_k carried into every projected column."""
    if r[k, k] == 0:
        return err
    growth = float(np.max(np.abs(r[k, k + 1:]) / abs(r[k, k]), initial=0.0))
    return np.sqrt(err**2 + (A_LSB / 2) ** 2 + (err * growth) ** 2)


def numpy_sorted_qr(h, nv, model_perm, margin):
    """Sorted QR in double. Where the model's column is within the tie margin of
    the smallest norm, the model's choice is followed and counted."""
    nr, nt = h.shape
    rows = nr + nt
    a = np.vstack([h, np.sqrt(nv) * np.eye(nt)]).astype(complex)
    perm = list(range(nt))
    r = np.zeros((nt, nt), complex)
    q = np.zeros((rows, nt), complex)
    length = np.zeros((nt, nt))  # |a_j| at step k, before the projection
    floor = [False] * nt
    deficient = [False] * nt
    step_err = np.zeros(nt)
    err = A_LSB / 2
    ties = 0
    errors = []

    for k in range(nt):
        # a column is at the noise floor when its length is within the rounding error of zero
        step_err[k] = err
        slack = 4 * np.sqrt(k + 1) * A_LSB * np.sqrt(rows)
        lengths = np.sqrt(np.sum(np.abs(a[:, k:]) ** 2, axis=0))
        best = k + int(np.argmin(lengths))
        pick = best
        if model_perm[k] in perm[k:]:
            chosen = perm.index(model_perm[k])
            if chosen != best:
                l_chosen = lengths[chosen - k]
                l_best = lengths[best - k]
                if l_chosen - l_best <= margin * l_best + slack:
                    ties += 1
                    pick = chosen
                else:
                    errors.append(
                        f"step {k}: model picks user {model_perm[k]} (length {l_chosen:.6g}), "
                        f"NumPy user {perm[best]} (length {l_best:.6g})")
        else:
            errors.append(f"step {k}: model user {model_perm[k]} is not among the remaining columns")

        a[:, [k, pick]] = a[:, [pick, k]]
        r[:k, [k, pick]] = r[:k, [pick, k]]
        perm[k], perm[pick] = perm[pick], perm[k]
        length[k, k:] = np.sqrt(np.sum(np.abs(a[:, k:]) ** 2, axis=0))

        n_k = float(length[k, k] ** 2)
        floor[k] = length[k, k] <= np.sqrt(RANK_MIN) + slack
        if n_k < RANK_MIN:
            deficient[k] = True
            continue
        r[k, k] = np.sqrt(n_k)
        q[:, k] = a[:, k] / r[k, k]
        for j in range(k + 1, nt):
            r[k, j] = np.vdot(q[:, k], a[:, j])
            a[:, j] -= q[:, k] * r[k, j]
        err = next_error(err, r, k)

    return perm, r, q[:nr, :].conj().T, length, step_err, floor, deficient, ties, errors


def run_case(tool, args, margin):
    out = subprocess.run([tool] + args, check=True, capture_output=True, text=True).stdout
    res = json.loads(out)
    nr, nt = res["nr"], res["nt"]
    h = np.array([[complex(re, im) for re, im in row] for row in res["h"]]) * A_LSB
    nv = res["nv"] / 2**22
    model_r = np.array([[complex(re, im) for re, im in row] for row in res["r"]]) * A_LSB
    model_qh = np.array([[complex(re, im) for re, im in row] for row in res["qh"]]) * Q_LSB

    perm, r, qh, length, step_err, floor, deficient, ties, errors = numpy_sorted_qr(h, nv, res["perm"], margin)
    if perm != res["perm"]:
        errors.append(f"ordering {res['perm']} against NumPy {perm}")

    # R within its rounding plus the residual error carried through q, Q^H within the residual error over |R_kk|
    worst_r = 0.0
    worst_q = 0.0
    floor_streams = 0
    for k in range(nt):
        err = step_err[k]
        if floor[k]:
            # In exact arithmetic this column is (nearly) dependent, and the model holds rounding noise
            # here. Either flag is accepted, and R_kk must stay at the noise level.
            floor_streams += 1
            bound = np.sqrt(RANK_MIN) + 8 * np.sqrt(k + 1) * A_LSB * np.sqrt(nr + nt)
            if abs(model_r[k, k]) > bound:
                errors.append(f"stream {k} at the noise floor has R_kk {abs(model_r[k, k]):.3g} > {bound:.3g}")
            continue
        if deficient[k] != res["deficient"][k]:
            errors.append(f"stream {k} deficient {res['deficient'][k]} against NumPy {deficient[k]}")
            continue
        if deficient[k]:
            continue
        rkk = abs(r[k, k])
        tol_r = 2 * A_LSB + 1e-3 * np.abs(r[k, k:]) + 6 * err * (1 + length[k, k:] / rkk)
        worst_r = max(worst_r, float(np.max(np.abs(model_r[k, k:] - r[k, k:]) / tol_r)))
        tol_q = 2 * Q_LSB + 6 * err / rkk
        worst_q = max(worst_q, float(np.max(np.abs(model_qh[k, :nr] - qh[k, :nr]) / tol_q)))
    if worst_r > 1.0:
        errors.append(f"R differs by {worst_r:.3g} times its tolerance")
    if worst_q > 1.0:
        errors.append(f"Q^H differs by {worst_q:.3g} times its tolerance")
    return errors, ties, worst_r, worst_q, floor_streams


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tool", default="build/model/jmd_modeltool")
    parser.add_argument("--seeds", type=int, default=12)
    parser.add_argument("--margin", type=float, default=1e-3,
                        help="relative norm difference treated as a tie")
    opts = parser.parse_args()

    cases = []
    for seed in range(1, opts.seeds + 1):
        for nr, nt in ((4, 2), (8, 4), (16, 8), (16, 4), (8, 8)):
            for snr in (0, 15, 30):
                for channel in ("iid", "coupled"):
                    cases.append(["--seed", str(seed), "--nr", str(nr), "--nt", str(nt),
                                  "--snr", str(snr), "--channel", channel])
        for nr, nt, rank in ((16, 8, 1), (16, 8, 5), (8, 4, 2), (4, 4, 3)):
            for noise in (["--snr", "20"], ["--snr", "40"], ["--nv", "0"]):
                cases.append(["--seed", str(seed), "--nr", str(nr), "--nt", str(nt),
                              "--channel", "rank", "--rank", str(rank)] + noise)

    failed = 0
    ties = 0
    floor_streams = 0
    worst_r = 0.0
    worst_q = 0.0
    for args in cases:
        errors, case_ties, case_r, case_q, case_floor = run_case(opts.tool, args, opts.margin)
        ties += case_ties
        floor_streams += case_floor
        worst_r = max(worst_r, case_r)
        worst_q = max(worst_q, case_q)
        if errors:
            failed += 1
            print("FAIL " + " ".join(args))
            for e in errors:
                print("  " + e)

    print(f"{len(cases)} channels, {failed} failed, {ties} near-tie orderings followed, "
          f"{floor_streams} streams at the noise floor, worst R {worst_r:.3f} and Q^H {worst_q:.3f} of tolerance")
    if failed:
        print("FAIL")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
