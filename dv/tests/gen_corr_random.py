#!/usr/bin/env python3
"""Random correlated-decoding cases, one per distance: Y errors with CORR 1."""

import argparse
import os
import random
import sys

DISTANCES = tuple(range(3, 18, 2))
# Distances the harness build of distance 5 and W = 10 holds
SMALL = (3, 5)
ROUND_PERIOD = 575  # the round spacing of the small-build targets
# Decode cycles of one basis window that the spacing of the small builds
# allows for on average
DECODE_BUDGET = 1200
# Data error rates, all Paulis together, and measurement error rates
DATA = {"small": (0.01, 0.02, 0.04), "large": (0.005, 0.01, 0.02)}
MEAS = (0.005, 0.01, 0.02)
# Shares of X, Y and Z in the separate-rate model, Y rare or absent in some
SHARES = ((1, 1, 1), (1, 2, 1), (2, 1, 1), (1, 1, 2), (1, 0, 1), (0, 1, 1), (1, 1, 0), (3, 1, 3))


def random_weights(rng):
    word = 0
    for field in range(8):
        word |= rng.randint(1, 7) << (4 * field)
    return word


def rate(value):
    return f"{value:.6f}".rstrip("0").rstrip(".")


class Case:
    def __init__(self, rng, distance, arguments, options):
        self.rng = rng
        self.distance = distance
        self.arguments = arguments
        self.options = options
        self.small = distance in SMALL
        self.streams = ",".join(str(stream) for stream in range(options.streams))
        self.lines = []

    def emit(self, text):
        self.lines.append(text)

    def noise(self, model, erasure, codecap):
        rng = self.rng
        data = rng.choice(DATA["small" if self.small else "large"])
        meas = 0.0 if codecap else rng.choice(MEAS)
        erase = rng.choice((0.02, 0.04)) if erasure else 0.0
        if model == "depolarizing":
            self.emit(f"noise data={rate(data)} meas={rate(meas)} erase={rate(erase)}")
            return
        shares = rng.choice(SHARES)
        total = sum(shares)
        px, py, pz = (data * share / total for share in shares)
        self.emit(f"noise px={rate(px)} py={rate(py)} pz={rate(pz)} meas={rate(meas)} "
                  f"erase={rate(erase)}")

    # Noise model and erasure of each run. Small codes run all four, large
    # ones two, so neighbouring large distances together cover the four.
    def segments(self):
        modes = [(model, erasure) for model in ("depolarizing", "pauli") for erasure in (0, 1)]
        if not self.small:
            index = (self.distance - 7) // 2
            modes = [modes[0], modes[3]] if index % 2 == 0 else [modes[1], modes[2]]
        if self.options.long:
            modes = modes * 2
        self.rng.shuffle(modes)
        return modes

    def window_and_rounds(self):
        rng = self.rng
        if self.small:
            window = rng.choice([w for w in (2, 4, 6, 8, 10) if w <= self.options.max_window])
            extra = (4, 40) if self.options.long else (4, 16)
        else:
            window = rng.choice((2, 4, 6) if self.options.long else (2, 4))
            extra = (4, 24) if self.options.long else (2, 4)
        return window, rng.randint(window + extra[0], window + extra[1])

    # A run of rounds with CORR 1. Sometimes the field goes off and on again,
    # or new weights come, in the middle of the run through the epoch rule.
    # On the small builds, whose 16 round slots per stream fill when decodes
    # fall behind, the rounds come far enough apart for two decodes a window
    # on every stream, and the run must end with no round dropped for overflow.
    def spacing(self, window):
        if not self.small:
            return ROUND_PERIOD, ""
        slots = -(-4 * self.options.streams * DECODE_BUDGET // (window * ROUND_PERIOD))
        if slots <= 1:
            return ROUND_PERIOD, ""
        return slots * ROUND_PERIOD, f" spacing={slots * ROUND_PERIOD}"

    def run(self, rounds, window):
        rng = self.rng
        pause, spacing = self.spacing(window)
        if rng.random() < 0.5 and rounds > 4:
            first = rng.randint(1, rounds - 3)
            second = rng.randint(1, rounds - first - 2)
            self.emit(f"run streams={self.streams} rounds={first} final=0{spacing}")
            if self.small:
                self.emit(f"idle cycles={pause}")
            if rng.random() < 0.5:
                self.emit("config corr=0")
                self.emit(f"run streams={self.streams} rounds={second} final=0{spacing}")
                if self.small:
                    self.emit(f"idle cycles={pause}")
                self.emit("config corr=1")
            else:
                self.emit(f"weights value=0x{random_weights(rng):08x}")
                self.emit("config")
                self.emit(f"run streams={self.streams} rounds={second} final=0{spacing}")
                if self.small:
                    self.emit(f"idle cycles={pause}")
            self.emit(f"run streams={self.streams} rounds={rounds - first - second} final=1{spacing}")
        else:
            self.emit(f"run streams={self.streams} rounds={rounds} final=1{spacing}")
        if self.small:
            self.emit("expect_status overflow=0")

    def write(self):
        rng = self.rng
        d = self.distance
        self.emit(f"# Generated by dv/tests/gen_corr_random.py {self.arguments}, distance {d}; "
                  "rerun the script rather than edit it")
        self.emit(f"seed {rng.randrange(1, 1 << 20)}")
        covers = ["settings_checked", "corr_window", "corr_marks", f"dist_{d}", "basis_x",
                  "basis_z", "erasure_edge"]
        self.emit("cover " + " ".join(covers))
        if rng.random() < 0.5:
            self.emit(f"backpressure p={rng.choice((0.1, 0.3))}")
        if rng.random() < 0.5:
            self.emit(f"gaps p={rng.choice((0.1, 0.2))}")
        for model, erasure in self.segments():
            window, rounds = self.window_and_rounds()
            codecap = int(rng.random() < 0.25)
            self.noise(model, erasure, codecap)
            self.emit(f"weights value=0x{random_weights(rng):08x}")
            streams = f" streams={self.options.streams}" if self.options.streams > 1 else ""
            self.emit(f"config dist={d} win={window} basis=both codecap={codecap} "
                      f"erasure={erasure} logical={int(rng.random() < 0.15)}{streams} corr=1")
            self.run(rounds, window)
            self.emit("check")
        return "\n".join(self.lines) + "\n"


def generate(description, case_class, default_prefix, seed_scale):
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("--seed", type=int, default=1, help="seed of the whole set")
    parser.add_argument("--out", default=os.path.join(os.path.dirname(__file__), "cases"))
    parser.add_argument("--distances", default=",".join(str(d) for d in DISTANCES),
                        help="comma-separated distances to write")
    parser.add_argument("--long", action="store_true",
                        help="twice the segments and longer runs, for the run outside CI")
    parser.add_argument("--max-window", type=int, default=10,
                        help="largest W of the small distances (6 for the distance-3 build)")
    parser.add_argument("--streams", type=int, choices=(1, 2), default=1,
                        help="streams, served round robin (2 needs distances of 9 and below)")
    parser.add_argument("--prefix", default=default_prefix, help="case file name before _DD")
    options = parser.parse_args()

    # Only options away from their defaults go into the first line
    arguments = f"--seed {options.seed}"
    if options.distances != parser.get_default("distances"):
        arguments += f" --distances {options.distances}"
    if options.long:
        arguments += " --long"
    if options.max_window != 10:
        arguments += f" --max-window {options.max_window}"
    if options.streams != 1:
        arguments += f" --streams {options.streams}"
    if options.prefix != default_prefix:
        arguments += f" --prefix {options.prefix}"
    for distance in (int(d) for d in options.distances.split(",")):
        if distance not in DISTANCES:
            parser.error(f"distance {distance} is not one of {DISTANCES}")
        if options.streams > 1 and distance > 9:
            parser.error("more than one stream needs distances of 9 and below")
        rng = random.Random(options.seed * seed_scale + distance)
        text = case_class(rng, distance, arguments, options).write()
        path = os.path.join(options.out, f"{options.prefix}_{distance:02d}.txt")
        with open(path, "w") as handle:
            handle.write(text)
        print(path)
    return 0


def main():
    return generate(__doc__, Case, "corr_random", 100019)


if __name__ == "__main__":
    sys.exit(main())
