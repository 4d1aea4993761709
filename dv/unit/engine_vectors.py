#!/usr/bin/env python3
"""Vectors for the two-context engine testbench.

Writes one job per context into the folder given by --out (ctx0.txt,
ctx1.txt): the job parameters, signatures and Σ_y triangle of a job drawn by
dv/model/gen_job.py, and the bit-accurate model's γ̂ after every update,
its convergence records and its final statistics for that job run alone.
Both jobs share K and L, as two jobs in the engine always do.
"""

import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))

import dmn_model  # noqa: E402
import gen_job  # noqa: E402

DESC_ADDR = 0x1000


def read_image(path):
    memory = dmn_model.Memory()
    with open(path) as image:
        for line in image:
            address, value = line.split()
            memory.write(int(address, 16), int(value, 16).to_bytes(16, "little"))
    return memory


def write_context(args, seed, out, name):
    folder = os.path.join(out, name)
    lanes = dmn_model.BUILDS[args.build].lanes
    gen_job.main(["--out", folder, "--build", args.build, "--seed", str(seed),
                  "--K", str(args.K), "--L", str(args.L), "--M", "32",
                  "--sweeps", str(args.sweeps), "--no-trace"])
    memory = read_image(os.path.join(folder, "image.hex"))
    fields = dmn_model.parse_descriptor(memory.read(DESC_ADDR, dmn_model.DESCRIPTOR_BYTES))
    num_users, sig_len = fields["num_users"], fields["sig_len"]
    codes = dmn_model.load_signatures(memory, fields["sig_base"], num_users, sig_len)
    sy_re, sy_im, _ = dmn_model.load_sigma_y(memory, fields["sy_base"], fields["sy_pitch"],
                                             sig_len)

    # The model takes K from the codes, so a K below the build's range runs too
    engine = dmn_model.Engine(codes, sy_re, sy_im, fields["inv_sigma2"], keep_trace=True)
    records, active, early_exit = dmn_model.run_engine(
        engine, fields["sweep_limit"], fields["exit_threshold"], fields["decision_threshold"])

    lines = [f"P {sig_len} {num_users} {fields['sweep_limit']} {fields['inv_sigma2']} "
             f"{fields['exit_threshold']} {fields['decision_threshold']}"]
    for user in range(num_users):
        word = 0
        for lane in range(min(sig_len, lanes)):
            word |= int(codes[user][lane]) << (2 * lane)
        lines.append(f"A {user} {word:x}")
    for row in range(sig_len):
        for column in range(row, sig_len):
            lines.append(f"Y {row} {column} {sy_re[row][column]} {sy_im[row][column]}")
    for update in engine.trace:
        lines.append(f"G {update.user} {update.gamma_new}")
    for sweep, count, largest, rejected in records:
        lines.append(f"R {sweep} {count} {largest} {rejected}")
    lines.append(f"S {len(records)} {int(early_exit)} {active} {len(engine.trace)}")
    lines.append("X")
    with open(os.path.join(out, name + ".txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"{name}: seed {seed}, K = {num_users}, L = {sig_len}, {len(engine.trace)} updates, "
          f"{len(records)} sweeps, {active} active")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", choices=("small", "full"), required=True)
    parser.add_argument("--K", type=int, required=True)
    parser.add_argument("--L", type=int, required=True)
    parser.add_argument("--sweeps", type=int, default=2)
    parser.add_argument("--seeds", type=int, nargs=2, default=(1, 2))
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    for ctx, seed in enumerate(args.seeds):
        write_context(args, seed, args.out, f"ctx{ctx}")


if __name__ == "__main__":
    main()
