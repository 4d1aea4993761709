#!/usr/bin/env python3
"""Scenario and expected samples for the stream front end and builder bench.

Writes three files into the output folder:

* beats.txt: the source's beats in order, "tdata tlast" in hex, with a line
  "hold" where the source stops until the script releases it.
* script.txt: the steps of the testbench, one a line (see STEP_HELP).
* samples.txt: "job antenna row re im" for every sample that a job's build
  passes must see, computed from the specification's scaling rule.

Every descriptor is matched with one frame. A job that never fills, is
aborted or misses its tlast owes its frame, which the front end drops. A job
that sees an early tlast ends there and owes nothing. A job whose fill runs
when the stream is disabled ends with a stream error, and the rest of its
frames is dropped until software enables the stream at a frame boundary. Pair
steps queue two jobs, one in each context, with failed jobs between them.
Frames steps run cell-free jobs of one frame per access point, which owe
every frame they have not finished.
"""

import argparse
import random
from pathlib import Path

STEP_HELP = """
enable V                      set STREAM_ENABLE
go                            release the source at its next hold line
wait_held                     wait until the source stands at a hold line
idle N                        smp_tready must stay low for N cycles
cross                         release the source and end a job that never
                              filled in the cycle the held beat is taken
wait N                        let N cycles pass
job ID KIND L M SHIFT ARG SYSAT RESULT SAT PASSES
                              KIND 0 normal, 1 no fill, 2 abort after ARG
                              samples, 3 fill while disabled for ARG cycles,
                              4 flush in the scale pass, 5 reset after ARG
                              samples, 6 stream disabled after ARG
                              samples; SYSAT makes the engine model report a
                              Σ_y clamp; RESULT 0 fill done, 1 stream error,
                              2 neither; PASSES -1 leaves the count open
frames ID KIND L B M0 M1 M2 M3 ARG
                              cell-free job of B frames, frame i of Mi
                              antennas and sample shift (ID + i) mod 8,
                              its samples listed as job ID + i; KIND 0
                              all frames fill, 1 a failed descriptor owes
                              B frames, 2 the job fails ARG samples into
                              its third frame, 3 the job waits ARG cycles
                              for its banks with its frame offered, 4 a
                              second job of B frames in context 1 (IDs
                              from ID + B), 5 the stream is disabled at
                              the hold after frame ARG - 1
pair ID KIND L M0 SHIFT0 M1 SHIFT1 DROPS ARG
                              jobs ID in context 0 and ID + 1 in context 1,
                              DROPS failed jobs between them; KIND 0 both
                              fill, 1 the first ends ARG cycles before its
                              frame is released, 2 the first is aborted
                              after ARG samples, 3 the stream is disabled
                              after ARG samples of both frames
"""

KIND_NORMAL = 0
KIND_NO_FILL = 1
KIND_ABORT = 2
KIND_DISABLED = 3
KIND_FLUSH_SCALE = 4
KIND_RESET = 5
KIND_DISABLE_FRAME = 6

CF_NORMAL = 0
CF_DROPPED = 1
CF_FAIL_THIRD = 2
CF_BANK_WAIT = 3
CF_TWO = 4
CF_DISABLE_BETWEEN = 5

PAIR_BOTH = 0
PAIR_END_BEFORE = 1
PAIR_END_MIDFRAME = 2
PAIR_DISABLE = 3

RESULT_DONE = 0
RESULT_STREAM_ERROR = 1
RESULT_NONE = 2

SAMPLE_W = 9
PART_MIN = -(1 << 15)
PART_MAX = (1 << 15) - 1


def rnd(value, shift):
    """rnd(v, s) of the datapath chapter: round half up, s >= 0."""
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def sat(value, width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    return min(max(value, low), high), not low <= value <= high


def scale(part, shift):
    """The S9.0 sample of a 16-bit part and whether it saturated."""
    return sat(rnd(part, shift), SAMPLE_W)


def encode(sample, shift, rng):
    """A 16-bit part whose scaled value is the given S9.0 sample."""
    if shift == 0:
        return sample
    low = max(sample * (1 << shift) - (1 << (shift - 1)), PART_MIN)
    high = min(sample * (1 << shift) + (1 << (shift - 1)) - 1, PART_MAX)
    return rng.randint(low, high)


def saturating_part(shift, rng):
    """A 16-bit part that saturates at this shift."""
    while True:
        part = rng.choice([PART_MIN, PART_MAX, rng.randint(PART_MIN, PART_MAX)])
        if scale(part, shift)[1]:
            return part


class Scenario:
    def __init__(self, lanes, rng):
        self.lanes = lanes
        self.rng = rng
        self.beats = []
        self.script = []
        self.samples = []
        self.next_job = 0

    def hold(self):
        self.beats.append("hold")

    def step(self, text):
        self.script.append(text)

    def frame(self, rows, antennas, shift, saturate=False, extremes=False, tlast_at=None,
              extra=0):
        """Append one frame and return its parts per beat. tlast_at puts the tlast on that beat (from 1)
        instead of the last one, extra adds beats after beat M·L."""
        length = rows * antennas
        end = tlast_at if tlast_at is not None else length + extra
        parts = []
        for beat in range(end):
            pair = []
            for _ in range(2):
                if saturate and self.rng.random() < 0.05:
                    part = saturating_part(shift, self.rng)
                else:
                    if extremes and self.rng.random() < 0.2:
                        sample = self.rng.choice([-256, 255])
                    else:
                        sample = self.rng.randint(-256, 255)
                    part = encode(sample, shift, self.rng)
                pair.append(part)
            parts.append(pair)
            last = 1 if beat == end - 1 else 0
            word = (pair[0] & 0xFFFF) | ((pair[1] & 0xFFFF) << 16)
            self.beats.append(f"{word:08x} {last}")
        return parts

    def junk_frame(self, beats):
        for beat in range(beats):
            word = self.rng.getrandbits(32)
            self.beats.append(f"{word:08x} {1 if beat == beats - 1 else 0}")

    def expect_samples(self, job, parts, rows, passes, shift):
        saturated = False
        for antenna in range(passes):
            for row in range(rows):
                pair = parts[antenna * rows + row]
                re, re_clip = scale(pair[0], shift)
                im, im_clip = scale(pair[1], shift)
                saturated |= re_clip or im_clip
                self.samples.append(f"{job} {antenna} {row} {re} {im}")
        return saturated

    def job(self, kind, rows, antennas, shift, arg=0, sysat=0, saturate=False, extremes=False,
            early=None, missing=False):
        """One descriptor with the frame it is matched with."""
        job = self.next_job
        self.next_job += 1
        length = rows * antennas
        result = RESULT_NONE
        passes = -1
        saturated = 0
        if kind == KIND_NO_FILL:
            self.frame(rows, antennas, shift)
            passes = 0
        elif kind in (KIND_NORMAL, KIND_FLUSH_SCALE) and early is not None:
            parts = self.frame(rows, antennas, shift, tlast_at=early)
            passes = (early - 1) // rows
            self.expect_samples(job, parts, rows, passes, shift)
            result = RESULT_STREAM_ERROR
        elif kind == KIND_NORMAL and missing:
            parts = self.frame(rows, antennas, shift, extra=1 + self.rng.randint(0, 2 * rows))
            passes = antennas - 1
            self.expect_samples(job, parts, rows, passes, shift)
            result = RESULT_STREAM_ERROR
        elif kind in (KIND_NORMAL, KIND_FLUSH_SCALE):
            parts = self.frame(rows, antennas, shift, saturate=saturate, extremes=extremes)
            passes = antennas
            saturated = int(self.expect_samples(job, parts, rows, passes, shift)) | sysat
            result = RESULT_DONE if kind == KIND_NORMAL else RESULT_NONE
            if kind == KIND_FLUSH_SCALE:
                saturated = 0
        elif kind in (KIND_ABORT, KIND_RESET, KIND_DISABLE_FRAME):
            # The pass count depends on when the abort lands, so every
            # antenna of the frame is given for the passes that do run
            parts = self.frame(rows, antennas, shift)
            self.expect_samples(job, parts, rows, antennas, shift)
            assert 0 < arg < length
            if kind == KIND_DISABLE_FRAME:
                # The beat in flight when the stream is disabled completes
                # no antenna
                assert 0 < arg % rows < rows - 2
                passes = arg // rows
                result = RESULT_STREAM_ERROR
        elif kind == KIND_DISABLED:
            passes = 0
        self.step(f"job {job} {kind} {rows} {antennas} {shift} {arg} {sysat} {result} "
                  f"{saturated} {passes}")


    def pair(self, kind, rows, antennas, shifts, drops, arg=0):
        """Two jobs queued together, with the frames of DROPS failed jobs
        between their frames."""
        job = self.next_job
        self.next_job += 2
        if kind == PAIR_DISABLE:
            # Away from the first frame's end, so that the beat in flight
            # does not decide whether the first fill is still running
            first = rows * antennas[0]
            assert 0 < arg < first - 2 or first + 2 < arg < first + rows * antennas[1]
        if kind == PAIR_END_BEFORE:
            self.hold()
        parts = self.frame(rows, antennas[0], shifts[0])
        if kind != PAIR_END_BEFORE:
            self.expect_samples(job, parts, rows, antennas[0], shifts[0])
        for index in range(drops):
            self.junk_frame(rows * (antennas[0] + index))
        parts = self.frame(rows, antennas[1], shifts[1])
        self.expect_samples(job + 1, parts, rows, antennas[1], shifts[1])
        self.step(f"pair {job} {kind} {rows} {antennas[0]} {shifts[0]} {antennas[1]} "
                  f"{shifts[1]} {drops} {arg}")

    def cell_free(self, kind, rows, antennas, arg=0):
        """A cell-free job with one frame per AP, in AP order."""
        job = self.next_job
        frames = len(antennas)
        users = 2 if kind == CF_TWO else 1
        self.next_job += frames * users
        for user in range(users):
            for ap, count in enumerate(antennas):
                frame_job = job + user * frames + ap
                shift = frame_job % 8
                if kind == CF_DISABLE_BETWEEN and ap == arg:
                    self.hold()
                if kind == CF_DROPPED or (kind == CF_FAIL_THIRD and ap > 2) \
                        or (kind == CF_DISABLE_BETWEEN and ap >= arg):
                    self.junk_frame(rows * count)
                    continue
                parts = self.frame(rows, count, shift)
                self.expect_samples(frame_job, parts, rows, count, shift)
        padded = list(antennas) + [0] * (4 - frames)
        self.step(f"frames {job} {kind} {rows} {frames} " + " ".join(map(str, padded)) + f" {arg}")


def build_scenario(lanes, rng, big, contexts):
    s = Scenario(lanes, rng)
    if lanes == 16:
        shapes = [8, 12, 16]
    else:
        shapes = [32, 65, 128]
    short = shapes[0]
    antennas_min = 16

    # Out of reset the stream is disabled and the source waits at a hold
    s.hold()
    s.step("wait 20")
    s.step("enable 1")
    s.step("go")

    # Back-to-back frames at one beat a clock, every shift
    for shift in range(8):
        rows = shapes[shift % len(shapes)]
        s.job(KIND_NORMAL, rows, antennas_min + shift % 3, shift, arg=3, extremes=True)
    s.step("idle 40")

    # Saturating samples, and a Σ_y clamp reported by the engine
    s.job(KIND_NORMAL, short, antennas_min, 0, saturate=True)
    s.job(KIND_NORMAL, shapes[1], antennas_min, 7, saturate=True)
    s.job(KIND_NORMAL, short, antennas_min, 2, sysat=1)

    # A job that never fills owes its frame; the next job gets its own
    s.job(KIND_NO_FILL, short, antennas_min, 1, arg=5)
    s.job(KIND_NORMAL, shapes[-1], antennas_min, 3)
    s.job(KIND_NO_FILL, shapes[1], antennas_min + 1, 0, arg=2)
    s.job(KIND_NO_FILL, short, antennas_min, 0, arg=2)
    s.job(KIND_NORMAL, short, antennas_min, 4)
    s.step("idle 30")

    # Early and missing tlast
    s.job(KIND_NORMAL, short, antennas_min, 2, early=3 * short + 5)
    s.step("idle 30")
    s.job(KIND_NORMAL, short, antennas_min, 2, early=1)
    s.job(KIND_NORMAL, shapes[1], antennas_min, 5)
    s.job(KIND_NORMAL, short, antennas_min, 1, missing=True)
    s.job(KIND_NORMAL, short, antennas_min, 1)
    s.job(KIND_NORMAL, shapes[-1], antennas_min, 6, early=shapes[-1] * antennas_min - 1)
    s.job(KIND_NORMAL, short, antennas_min, 0)

    # Aborts in the fill and in the scale pass
    s.job(KIND_ABORT, short, antennas_min, 2, arg=2 * short + 3)
    s.job(KIND_NORMAL, short, antennas_min, 2)
    s.job(KIND_FLUSH_SCALE, shapes[1], antennas_min, 3)
    s.step("idle 30")
    s.job(KIND_NORMAL, shapes[1], antennas_min, 3)

    # While disabled, beats are dropped, and a job that starts to fill ends at
    # once with a stream error
    s.hold()
    s.step("wait_held")
    s.step("enable 0")
    s.junk_frame(3 * short + 1)
    s.junk_frame(short)
    s.hold()
    s.step("go")
    s.job(KIND_DISABLED, short, antennas_min, 0, arg=4 * short)
    s.step("wait_held")
    s.step("enable 1")
    s.step("go")
    s.job(KIND_NORMAL, short, antennas_min, 0)

    # A job whose frame flows when the stream is disabled ends with a stream
    # error, and the rest of its frame is dropped. Software enables the
    # stream again at the frame boundary.
    s.job(KIND_DISABLE_FRAME, shapes[1], antennas_min, 6, arg=3 * shapes[1] + 4)
    s.hold()
    s.step("wait_held")
    s.step("enable 1")
    s.step("go")
    s.job(KIND_NORMAL, short, antennas_min, 5)

    # Reset in mid-frame with the source left running; software then waits
    # for the frame boundary and enables the stream again
    s.job(KIND_RESET, shapes[1], antennas_min, 1, arg=shapes[1] * 2 + 7)
    s.hold()
    s.step("wait_held")
    s.step("enable 1")
    s.step("go")
    for shift in (0, 4, 7):
        s.job(KIND_NORMAL, short, antennas_min, shift)

    # A job that never filled ends in the cycle the owed tlast of the job
    # before is dropped, so the count takes a frame and gives one back at
    # the same edge. One frame is owed after it, and then none.
    s.job(KIND_NO_FILL, short, antennas_min, 0, arg=2)
    s.beats.insert(len(s.beats) - 1, "hold")
    s.step("wait_held")
    s.frame(short, antennas_min, 0)
    s.hold()
    s.step("cross")
    s.step("wait_held")
    s.step("idle 30")
    s.step("go")

    # Two contexts: frames go to their owners in job order, dropped frames
    # between them, and a job that ends early, before or inside its frame,
    # while the next one waits
    if contexts > 1:
        for drops in range(3):
            s.pair(PAIR_BOTH, short, (antennas_min, antennas_min + 1), (2, 5), drops)
        s.pair(PAIR_BOTH, shapes[-1], (antennas_min + 2, antennas_min), (7, 0), 1)
        s.pair(PAIR_END_BEFORE, short, (antennas_min, antennas_min), (1, 3), 1, arg=20)
        s.pair(PAIR_END_BEFORE, shapes[1], (antennas_min + 1, antennas_min), (0, 4), 0, arg=5)
        s.pair(PAIR_END_MIDFRAME, short, (antennas_min, antennas_min + 3), (6, 2), 0,
               arg=3 * short + 2)
        s.pair(PAIR_END_MIDFRAME, shapes[1], (antennas_min, antennas_min), (3, 3), 2,
               arg=shapes[1] * antennas_min - 1)

        # The stream is disabled while both fills run, and while the second
        # job takes its frame after the first has finished its own
        for arg in (2 * short + 3, short * (antennas_min + 5) + 3):
            s.pair(PAIR_DISABLE, short, (antennas_min, antennas_min + 6), (4, 1), 1, arg=arg)
            s.hold()
            s.step("wait_held")
            s.step("enable 1")
            s.step("go")

    # Cell-free jobs: B frames each in AP order, drops of B frames for a
    # failed descriptor, a failure in the third frame, a job that waits for
    # its banks with its frame offered, and two jobs in two contexts
    if contexts > 1:
        s.cell_free(CF_NORMAL, short, (antennas_min, antennas_min + 2))
        s.cell_free(CF_NORMAL, shapes[1], (antennas_min + 1, antennas_min, antennas_min + 3,
                                           antennas_min))
        s.cell_free(CF_DROPPED, short, (antennas_min, antennas_min + 1, antennas_min))
        s.cell_free(CF_NORMAL, short, (antennas_min,))
        s.cell_free(CF_FAIL_THIRD, short, (antennas_min, antennas_min, antennas_min + 1,
                                           antennas_min), arg=short + 3)
        s.job(KIND_NORMAL, short, antennas_min, 3)
        s.cell_free(CF_BANK_WAIT, short, (antennas_min, antennas_min + 1), arg=60)
        s.cell_free(CF_TWO, short, (antennas_min, antennas_min + 1))
        s.step("idle 30")

        # The stream is disabled between the frames of a cell-free job
        s.cell_free(CF_DISABLE_BETWEEN, short, (antennas_min, antennas_min + 1, antennas_min),
                    arg=1)
        s.hold()
        s.step("wait_held")
        s.step("enable 1")
        s.step("go")
        s.job(KIND_NORMAL, short, antennas_min, 6)

    # The largest frames
    if big:
        s.job(KIND_NORMAL, short, 256, 5, extremes=True)
        s.job(KIND_NORMAL, shapes[-1], 64 if lanes == 128 else 256, 2)
    s.step("idle 20")
    return s


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--lanes", type=int, choices=(16, 128), required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--no-big", action="store_true", help="leave out the M = 256 frames")
    parser.add_argument("--contexts", type=int, choices=(1, 2), default=2,
                        help="job contexts of the build; one leaves out the pair steps")
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    scenario = build_scenario(args.lanes, rng, not args.no_big, args.contexts)
    args.out.mkdir(parents=True, exist_ok=True)
    (args.out / "beats.txt").write_text("\n".join(scenario.beats) + "\n")
    (args.out / "script.txt").write_text("\n".join(scenario.script) + "\nend\n")
    (args.out / "samples.txt").write_text("\n".join(scenario.samples) + "\n")
    print(f"{scenario.next_job} jobs, {len(scenario.beats)} beats, "
          f"{len(scenario.samples)} expected samples")


if __name__ == "__main__":
    main()
