import os
import subprocess

from agc_model import AgcModel, LATENCY, LEVEL_STEP_RESET, WRITE_DELAY

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
BUILD_ROOT = os.path.join(ROOT, "build", "tests", "agc")

# sample_job_t fields, least significant first
JOB_FIELDS = [("ch", 5), ("seq", 2), ("reinit", 1), ("repeat_job", 1), ("track", 1),
              ("restart", 1), ("first_ontime", 1), ("nco", 41), ("i", 12), ("q", 12), ("gap", 1),
              ("los", 1)]
FLOW_FIELDS = [("ch", 5), ("seq", 2), ("reinit", 1), ("repeat_job", 1), ("track", 1),
               ("restart", 1), ("first_ontime", 1), ("nco", 41), ("gap", 1), ("los", 1),
               ("sparity", 1), ("i", 16), ("q", 16), ("step", 1)]
SIGNED = {"i", "q"}


def pack(fields, values):
    word, position = 0, 0
    for name, width in fields:
        word |= (values[name] & ((1 << width) - 1)) << position
        position += width
    return word


def unpack(fields, word):
    values, position = {}, 0
    for name, width in fields:
        value = (word >> position) & ((1 << width) - 1)
        if name in SIGNED and value >> (width - 1):
            value -= 1 << width
        values[name] = value
        position += width
    return values


def owed_of(job):
    """T/4 interpolants of the job, bits 4:3 of its nco_step_t."""
    return (job["nco"] >> 3) & 3


class Stream:
    """Cycle-by-cycle stimulus: a job, the modulation, AGC_LOOP, AGC_TRACK, LEVEL_STEP and arm
    requests.

    AGC_TRACK is given as the unit's 20-bit port, dc in bits 4:0 up to agc in bits 19:15.
    """

    def __init__(self):
        # (valid, job dict or None, modulation, agc_loop, arm, arm_ch, agc_track, level_step)
        self.cycles = []

    def add(self, job=None, modulation=0, agc_loop=0, arm=False, arm_ch=0, agc_track=0,
            level_step=LEVEL_STEP_RESET):
        if job is not None:
            job = dict({"track": 0}, **job)
        self.cycles.append((job is not None, job, modulation, agc_loop, arm, arm_ch, agc_track,
                            level_step))

    def write(self, path):
        with open(path, "w") as handle:
            for valid, job, modulation, agc_loop, arm, arm_ch, agc_track, level in self.cycles:
                word = pack(JOB_FIELDS, job) if job else 0
                handle.write(f"{int(valid):x} {word:x} {modulation:x} {agc_loop:x} "
                             f"{agc_track:x} {int(arm):x} {arm_ch:x} {level:x}\n")


def expected(stream, trace=None):
    """Expected output lines and parity acknowledges, from the model."""
    model = AgcModel(trace)
    outputs, acks = [], []
    arm_cycle, arm_ch, armed = None, 0, False
    loops = [entry[3] for entry in stream.cycles]
    jobs = [(cycle, entry) for cycle, entry in enumerate(stream.cycles) if entry[0]]
    arm_events = [(cycle, entry[5]) for cycle, entry in enumerate(stream.cycles) if entry[4]]
    arm_index = 0
    tracks = [entry[6] for entry in stream.cycles]
    levels = [entry[7] for entry in stream.cycles]
    for cycle, (_, job, modulation, _, _, _, _, _) in jobs:
        write_cycle = cycle + WRITE_DELAY
        while arm_index < len(arm_events) and arm_events[arm_index][0] + 1 <= write_cycle:
            arm_cycle, arm_ch = arm_events[arm_index]
            armed = True
            arm_index += 1
        inject = armed and arm_ch == job["ch"]
        if inject:
            armed = False
            acks.append(write_cycle + 1)
        loop = loops[cycle + 1] if cycle + 1 < len(loops) else loops[-1]
        track = tracks[cycle + 1] if cycle + 1 < len(tracks) else tracks[-1]
        level = levels[cycle + 1] if cycle + 1 < len(levels) else levels[-1]
        y_i, y_q, sparity, flag = model.job(job["ch"], job["i"], job["q"], modulation, loop,
                                            job["repeat_job"], job["los"], job["reinit"], inject,
                                            track if job["track"] else None, owed_of(job), level)
        flow = {name: job[name] for name, _ in FLOW_FIELDS if name in job}
        flow.update(i=y_i, q=y_q, sparity=sparity, step=flag)
        outputs.append((cycle + LATENCY, flow))
    return outputs, acks, model


def run(stream, name, seed=1, build="agc"):
    # One build folder per test, because the test runner starts tests in parallel.
    build = os.path.join(BUILD_ROOT, build)
    os.makedirs(build, exist_ok=True)
    stim = os.path.join(build, name + ".stim")
    log = os.path.join(build, name + ".log")
    stream.write(stim)
    env = dict(os.environ, OMP_NUM_THREADS="2", SEED=str(seed))
    result = subprocess.run(
        [os.path.join(ROOT, "dv", "vsim"), "tb_agc", "dv/agc/tb.f", build,
         f"+stim={stim}", f"+log={log}", f"+max_cycles={len(stream.cycles) + 200}"],
        cwd=ROOT, env=env, capture_output=True, text=True)
    print(result.stdout.strip())
    if result.returncode != 0 or "FAIL" in result.stdout:
        print(result.stderr.strip()[-3000:])
        raise SystemExit(f"FAIL: simulation {name} exited with {result.returncode}")
    outputs, acks = [], []
    with open(log) as handle:
        for line in handle:
            parts = line.split()
            if parts[0] == "O":
                outputs.append((int(parts[1]), unpack(FLOW_FIELDS, int(parts[2], 16))))
            elif parts[0] == "D":
                acks.append(int(parts[1]))
    return outputs, acks


def compare(stream, name, seed=1, build="agc", limit=10, trace=None):
    """Runs the stream and checks every output bit for bit. Returns the model."""
    want, want_acks, model = expected(stream, trace)
    got, got_acks = run(stream, name, seed, build)
    errors = 0
    if len(got) != len(want):
        print(f"{name}: {len(got)} outputs, expected {len(want)}")
        errors += 1
    for index, ((cycle, flow), (want_cycle, want_flow)) in enumerate(zip(got, want)):
        if cycle != want_cycle or flow != want_flow:
            errors += 1
            if errors <= limit:
                print(f"{name}: job {index} at cycle {cycle} (expected {want_cycle})")
                for field in flow:
                    if flow[field] != want_flow.get(field):
                        print(f"    {field}: got {flow[field]} expected {want_flow.get(field)}")
    if got_acks != want_acks:
        errors += 1
        print(f"{name}: parity acknowledges at {got_acks[:8]}, expected {want_acks[:8]}")
    return errors, got, model
