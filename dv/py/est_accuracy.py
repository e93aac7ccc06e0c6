"""Accuracy of the channel estimator: channel MSE against the floating-point model, and 16-QAM SER through
the detector against the detector given the true channel.

  mse    channel MSE of the bit-exact model and of the floating-point model against the true channel
  ser    SER curves of estimator -> detector (bit-exact models) and of the detector on the true channel
         with no phase error, the gap at SER 1e-2, and the same chain with CTRL.SLOPE clear
  sweep  RMS phase error of the tracking loop over LOOP_GAIN settings, optionally with the SER at one point

The bit-exact estimator and detector run as their C models in one shared library (dv/accuracy/
dh_est_accuracy.c). Packets come from dh_est_packets: the impairments start at the first data symbol by
default (phase zero in the training, as the training sets the phase reference), or at the first training
symbol with --impair-training.
"""
import os

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import argparse  # noqa: E402
import ctypes  # noqa: E402
import math  # noqa: E402
import multiprocessing  # noqa: E402
import sys  # noqa: E402
import time  # noqa: E402

import numpy as np  # noqa: E402

import dh_est_float_model  # noqa: E402
import dh_est_packets  # noqa: E402
import dh_stimulus  # noqa: E402
from accuracy import BOOTSTRAP_SAMPLES, BOOTSTRAP_SEED, crossing  # noqa: E402
from dh_channel import MOD_NAMES, N_ANT, QAM16, QAM64, QAM256, QPSK  # noqa: E402
from dh_est_packets import CTRL_SLOPE, REGISTERS  # noqa: E402

# Targets of the estimator's architecture
TARGET_MSE_DB = 0.2
TARGET_GAP_DB = 1.5
TARGET_SER = 1e-2

MSE_SNR_DB = [10.0, 20.0, 30.0]
MSE_PACKETS = 24
SER_GRID_DB = [19.0, 20.0, 21.0, 22.0, 23.0]
SER_PACKETS = 12
DATA_SYMBOLS = 300
SLOPE_OFF_SNR_DB = [23.0, 30.0]
SLOPE_OFF_PACKETS = 4
SWEEP_GAINS = "2,2 0,0 1,1 3,3 4,4 1,3 3,1 2,4 4,2 1,2 2,1"
SWEEP_SNR_DB = 21.0
SWEEP_PACKETS = 6

MODULATIONS = {"qpsk": QPSK, "16qam": QAM16, "64qam": QAM64, "256qam": QAM256}
CONFIG_ORDER = ("ctrl", "taps", "noise_var", "pilot_signs", "pilot_cfg", "loop_gain")
IQ_SCALE = 2.0**-12

library = None


def load(path):
    global library
    library = ctypes.CDLL(str(path))
    if library.dh_est_acc_n_ant() != N_ANT or library.dh_est_acc_n_tones() != dh_est_packets.N_TONES:
        raise RuntimeError(f"{path} is built for another size")


def pointer(array):
    return array.ctypes.data_as(ctypes.c_void_p)


def bit_exact_estimate(packet, registers):
    """The estimator's C model on one packet: port integers of H and of the rotated data tones."""
    tones = len(packet.tone_map.data_tones)
    samples = np.ascontiguousarray(packet.samples)
    entry = np.ascontiguousarray(packet.tone_map.entry)
    config = (ctypes.c_uint32 * len(CONFIG_ORDER))(*[registers[name] for name in CONFIG_ORDER])
    h = np.zeros((tones, N_ANT, N_ANT, 2), dtype=np.int16)
    y = np.zeros((packet.n_data, tones, N_ANT, 2), dtype=np.int16)
    phase = np.zeros(packet.n_data, dtype=np.uint32)
    slope = np.zeros(packet.n_data, dtype=np.uint32)
    nvar = ctypes.c_int()
    counters = (ctypes.c_uint32 * 4)()
    status = library.dh_est_acc_estimate(config, pointer(entry), packet.n_data, pointer(samples), tones, pointer(h),
                                         ctypes.byref(nvar), pointer(y), pointer(phase), pointer(slope), counters)
    if status:
        raise RuntimeError(f"estimator model failed on packet {packet.index} (code {status})")
    return {"h": h, "y": y, "nvar": nvar.value, "phase": phase, "slope": slope,
            "no_trained": counters[0], "saturation": counters[1], "no_pilot": counters[2]}


def bit_exact_detect(h, nvar, y, modulation):
    """The detector's C model on every data tone of every symbol; returns the levels [symbol, tone, stream]."""
    symbols, tones = y.shape[:2]
    vectors = symbols * tones
    tone = np.ascontiguousarray(np.tile(np.arange(tones, dtype=np.int32), symbols))
    llr = np.zeros((vectors, N_ANT * 8), dtype=np.int8)
    status = library.dh_est_acc_detect(tones, pointer(np.ascontiguousarray(h)), int(nvar), int(modulation), vectors,
                                       pointer(tone), pointer(np.ascontiguousarray(y)), pointer(llr))
    if status:
        raise RuntimeError(f"detector model failed (code {status})")
    level_i, level_q = dh_stimulus.hard_decisions(llr.reshape(vectors, N_ANT, 8).astype(np.int64),
                                                  [modulation] * N_ANT)
    return level_i.reshape(symbols, tones, N_ANT), level_q.reshape(symbols, tones, N_ANT)


def symbol_errors(levels, packet):
    level_i, level_q = levels
    return int(np.sum((level_i != packet.level_i) | (level_q != packet.level_q)))


def signed_turns(angle):
    return ((angle.astype(np.int64) + (1 << 23)) % (1 << 24) - (1 << 23)) / float(1 << 24)


def tracking_error_deg(estimate, packet):
    """RMS over data symbols and data tones of the phase left on the data tones after rotation, taken
    against the phase that the training symbols put into H (zero with clean training)."""
    data = packet.tone_map.data_tones
    kbar = float(np.mean(packet.tone_map.pilot_tones))
    applied = (2 * np.pi * signed_turns(estimate["phase"])[:, None]
               + 2 * np.pi * signed_turns(estimate["slope"])[:, None] * (data[None, :] - kbar))
    training = np.angle(np.mean(np.exp(1j * packet.phase[:dh_est_packets.N_LTF]), axis=0))[data]
    left = packet.phase[dh_est_packets.N_LTF:, data] - training[None, :] - applied
    left = np.angle(np.exp(1j * left))
    return float(np.degrees(np.sqrt(np.mean(left**2)))), float(np.degrees(np.max(np.abs(left))))


def loop_residuals_deg(estimate, packet, loop_gain):
    """Largest residual common phase e0 and largest residual slope e1 at the outermost pilot, in degrees,
    recovered exactly from the corrected phase and slope of every symbol. Either one past 180 degrees
    wraps."""
    phase_shift, slope_shift = loop_gain & 0x1F, (loop_gain >> 8) & 0x1F
    reach = float(np.max(np.abs(packet.tone_map.pilot_tones - np.mean(packet.tone_map.pilot_tones))))
    phi = delta = phi_rate = delta_rate = 0
    largest_e0 = largest_e1 = 0.0
    for corrected_phase, corrected_slope in zip(estimate["phase"].astype(np.int64), estimate["slope"].astype(np.int64)):
        e0 = (int(corrected_phase) - (phi + phi_rate) + (1 << 23)) % (1 << 24) - (1 << 23)
        e1 = (int(corrected_slope) - (delta + delta_rate) + (1 << 23)) % (1 << 24) - (1 << 23)
        phi_rate = (phi_rate + (e0 >> phase_shift)) % (1 << 24)
        delta_rate = (delta_rate + (e1 >> slope_shift)) % (1 << 24)
        phi, delta = int(corrected_phase), int(corrected_slope)
        largest_e0 = max(largest_e0, abs(e0) * 360.0 / (1 << 24))
        largest_e1 = max(largest_e1, abs(e1) * reach * 360.0 / (1 << 24))
    return largest_e0, largest_e1


def registers_with(loop_gain=None, slope=True):
    registers = dict(REGISTERS)
    if loop_gain is not None:
        registers["loop_gain"] = loop_gain
    if not slope:
        registers["ctrl"] &= ~CTRL_SLOPE
    return registers


def parse_gain(text):
    phase_shift, slope_shift = (int(value) for value in text.split(","))
    return phase_shift | slope_shift << 8


# Workers

def mse_job(job):
    index, snr_db, impair_training, impairments = job
    packet = dh_est_packets.make_packet(index, snr_db, 1, impair_training=impair_training, **impairments)
    exact = bit_exact_estimate(packet, REGISTERS)
    floating = dh_est_float_model.estimate(packet.samples, packet.tone_map.entry, REGISTERS)
    data = packet.tone_map.data_tones
    h_exact = (exact["h"][..., 0] + 1j * exact["h"][..., 1]) * IQ_SCALE
    result = {}
    for name, reference in (("true", packet.h[data]), ("training", packet.h_training[data])):
        result[f"exact_{name}"] = float(np.mean(np.abs(h_exact - reference) ** 2))
        result[f"float_{name}"] = float(np.mean(np.abs(floating["h"] - reference) ** 2))
    result["nvar_exact"] = exact["nvar"] * 2.0**-14
    result["nvar_float"] = floating["sigma2"]
    result["nvar_true"] = packet.sigma2
    result["saturation"] = exact["saturation"]
    return result


def ser_job(job):
    index, snr_db, variants, n_data, modulation, loop_gain, impair_training, impairments = job
    started = time.process_time()
    packet = dh_est_packets.make_packet(index, snr_db, n_data, modulation=modulation, impair_training=impair_training,
                                        **impairments)
    result = {"clipped": packet.clipped}
    for variant in variants:
        if variant == "true":
            levels = bit_exact_detect(packet.h_port, packet.nvar_port, packet.y_ref, modulation)
        else:
            estimate = bit_exact_estimate(packet, registers_with(loop_gain, slope=variant == "estimated"))
            levels = bit_exact_detect(estimate["h"], estimate["nvar"], estimate["y"], modulation)
            result[f"{variant}_tracking_deg"] = tracking_error_deg(estimate, packet)
            result[f"{variant}_saturation"] = estimate["saturation"]
            result[f"{variant}_no_pilot"] = estimate["no_pilot"]
        result[variant] = symbol_errors(levels, packet)
    result["cpu"] = time.process_time() - started
    return result


def sweep_job(job):
    index, snr_db, gain, n_data, impair_training, with_ser, impairments = job
    packet = dh_est_packets.make_packet(index, snr_db, n_data, impair_training=impair_training, **impairments)
    estimate = bit_exact_estimate(packet, registers_with(gain))
    rms, worst = tracking_error_deg(estimate, packet)
    e0, e1 = loop_residuals_deg(estimate, packet, gain)
    errors = None
    if with_ser:
        errors = symbol_errors(bit_exact_detect(estimate["h"], estimate["nvar"], estimate["y"], QAM16), packet)
    return rms, worst, errors, e0, e1


def impairments_of(args):
    return {"cfo_deg": args.cfo_deg, "sfo_ppm": args.sfo_ppm, "walk_deg": args.walk_deg}


def describe_impairments(args):
    timeline = "from the first training symbol" if args.impair_training else "from the first data symbol"
    return (f"impairments {timeline} (carrier ramp {args.cfo_deg:g} deg a symbol, sampling offset {args.sfo_ppm:g} ppm, "
            f"phase walk {args.walk_deg:g} deg rms)")


def make_pool(args):
    return multiprocessing.Pool(args.jobs, initializer=load, initargs=(args.library,))


# Commands

def paired_interval(statistic, count):
    rng = np.random.default_rng(BOOTSTRAP_SEED)
    values = np.array([statistic(rng.integers(0, count, count)) for _ in range(BOOTSTRAP_SAMPLES)])
    finite = values[np.isfinite(values)]
    if not len(finite):
        return math.nan, math.nan, len(values)
    return float(np.percentile(finite, 2.5)), float(np.percentile(finite, 97.5)), len(values) - len(finite)


def command_mse(args):
    packets = args.packets or MSE_PACKETS
    print(f"Channel MSE on the {len(dh_est_packets.ToneMap().data_tones)} data tones, {packets} packets (channel sets "
          f"0 to {packets - 1} of SEED_ACCURACY), {describe_impairments(args)}, registers at their reset values")
    failures = []
    started = time.time()
    with make_pool(args) as pool:
        for snr_db in args.snr or MSE_SNR_DB:
            results = pool.map(mse_job, [(index, snr_db, args.impair_training, impairments_of(args))
                                         for index in range(packets)])
            for reference in ("true", "training") if args.impair_training else ("true",):
                exact = np.array([result[f"exact_{reference}"] for result in results])
                floating = np.array([result[f"float_{reference}"] for result in results])
                difference = 10 * math.log10(exact.mean() / floating.mean())
                low, high, _ = paired_interval(
                    lambda index: 10 * math.log10(exact[index].mean() / floating[index].mean()), packets)
                passed = abs(difference) <= TARGET_MSE_DB
                label = "true channel" if reference == "true" else "channel as trained (impairment phase averaged)"
                print(f"MEASURE est_mse {snr_db:g} dB against the {label}: bit-exact {10 * math.log10(exact.mean()):.3f} "
                      f"dB, float {10 * math.log10(floating.mean()):.3f} dB, difference {difference:+.4f} dB (95% "
                      f"interval over packets [{low:+.4f}, {high:+.4f}]), target |difference| <= {TARGET_MSE_DB} dB: "
                      f"{'met' if passed else 'MISSED'}")
                if not passed:
                    failures.append(f"{snr_db:g} dB")
            nvar_exact = np.array([result["nvar_exact"] for result in results])
            nvar_float = np.array([result["nvar_float"] for result in results])
            nvar_true = np.array([result["nvar_true"] for result in results])
            print(f"MEASURE est_noise_variance {snr_db:g} dB: bit-exact/true mean {np.mean(nvar_exact / nvar_true):.4f} "
                  f"(rms deviation {np.sqrt(np.mean((nvar_exact / nvar_true - 1) ** 2)):.4f}), float/true mean "
                  f"{np.mean(nvar_float / nvar_true):.4f}, channel saturation count "
                  f"{sum(result['saturation'] for result in results)}")
    print(f"mse run time {time.time() - started:.0f} s")
    verdict = "PASSED" if not failures else "FAILED"
    print(f"TEST {verdict} (bit-exact channel MSE within {TARGET_MSE_DB} dB of the floating-point model"
          f"{': missed at ' + ', '.join(failures) if failures else ''})")
    return 0 if not failures else 1


def command_ser(args):
    packets = args.packets or SER_PACKETS
    grid = [float(value) for value in args.grid.split(",")] if args.grid else SER_GRID_DB
    slope_off_grid = ([float(value) for value in args.slope_off_snr.split(",") if value]
                      if args.slope_off_snr is not None else SLOPE_OFF_SNR_DB)
    slope_off_packets = min(packets, args.slope_off_packets or SLOPE_OFF_PACKETS)
    modulation = MODULATIONS[args.modulation]
    loop_gain = parse_gain(args.loop_gain) if args.loop_gain else REGISTERS["loop_gain"]
    n_data = args.symbols or DATA_SYMBOLS
    tones = len(dh_est_packets.ToneMap().data_tones)
    symbols = packets * n_data * tones * N_ANT
    print(f"{MOD_NAMES[modulation]} SER through estimator -> detector (bit-exact models), against the detector on "
          f"the true channel with no phase error: {packets} packets of {n_data} data symbols x {tones} data tones "
          f"({symbols} symbols per point), grid {grid} dB, LOOP_GAIN 0x{loop_gain:04x}, {describe_impairments(args)}, "
          f"channels of SEED_ACCURACY, packets of SEED_EST_PACKETS={dh_est_packets.SEED_EST_PACKETS}")
    started = time.time()
    jobs = []
    for snr_db in grid:
        for index in range(packets):
            jobs.append((index, snr_db, ("estimated", "true"), n_data, modulation, loop_gain, args.impair_training,
                         impairments_of(args)))
    for snr_db in slope_off_grid:
        for index in range(slope_off_packets):
            jobs.append((index, snr_db, ("slope_off",), n_data, modulation, loop_gain, args.impair_training,
                         impairments_of(args)))
    with make_pool(args) as pool:
        results = pool.map(ser_job, jobs, chunksize=1)
    cpu = sum(result["cpu"] for result in results)
    lookup = {(job[0], job[1], job[2]): result for job, result in zip(jobs, results)}
    per_packet = n_data * tones * N_ANT
    errors = {name: np.array([[lookup[(index, snr_db, ("estimated", "true"))][name] for index in range(packets)]
                              for snr_db in grid]) for name in ("estimated", "true")}

    def curve(name, index=None):
        chosen = errors[name] if index is None else errors[name][:, index]
        return [float(np.sum(row)) / (chosen.shape[1] * per_packet) for row in chosen]

    def point(name, index=None):
        return crossing(grid, curve(name, index))

    for number, snr_db in enumerate(grid):
        tracking = [lookup[(index, snr_db, ("estimated", "true"))]["estimated_tracking_deg"] for index in range(packets)]
        print(f"MEASURE est_ser_curve {snr_db:5.2f} dB: estimated {curve('estimated')[number]:.5f}  true channel "
              f"{curve('true')[number]:.5f}  (phase left on data tones: rms {np.sqrt(np.mean([t[0] ** 2 for t in tracking])):.2f}"
              f" deg, largest {max(t[1] for t in tracking):.1f} deg)")
    true_snr = point("true")
    estimated_snr = point("estimated")
    gap = estimated_snr - true_snr
    low, high, dropped = paired_interval(lambda index: point("estimated", index) - point("true", index), packets)
    passed = math.isfinite(gap) and gap <= TARGET_GAP_DB
    print(f"MEASURE true_channel_snr_at_ser_1e-2 {MOD_NAMES[modulation]} = {true_snr:.3f} dB")
    print(f"MEASURE estimated_snr_at_ser_1e-2 {MOD_NAMES[modulation]} = {estimated_snr:.3f} dB")
    print(f"MEASURE est_gap_to_true_channel {MOD_NAMES[modulation]} = {gap:.3f} dB (paired 95% interval over {packets} "
          f"packets [{low:.3f}, {high:.3f}] dB, {dropped} of {BOOTSTRAP_SAMPLES} resamples without a crossing on the "
          f"grid), target <= {TARGET_GAP_DB} dB: {'met' if passed else 'MISSED'}")

    slope_off_missed = True
    for snr_db in slope_off_grid:
        chosen = [lookup[(index, snr_db, ("slope_off",))] for index in range(slope_off_packets)]
        ser = sum(result["slope_off"] for result in chosen) / (slope_off_packets * per_packet)
        tracking = [result["slope_off_tracking_deg"] for result in chosen]
        factor = ser / TARGET_SER
        slope_off_missed = slope_off_missed and ser > TARGET_SER
        print(f"MEASURE est_slope_off_ser {snr_db:g} dB = {ser:.5f} over {slope_off_packets} packets ({factor:.1f} times "
              f"the 1e-2 target; phase left on data tones rms {np.sqrt(np.mean([t[0] ** 2 for t in tracking])):.1f} deg)")
    if slope_off_grid:
        print(f"MEASURE est_slope_off {'misses' if slope_off_missed else 'REACHES'} SER 1e-2 at every point run "
              f"({', '.join(f'{value:g}' for value in slope_off_grid)} dB)")
    clipped = sum(result["clipped"] for result in results)
    saturated = sum(result.get("estimated_saturation", 0) for result in results)
    no_pilot = sum(result.get("estimated_no_pilot", 0) for result in results)
    print(f"MEASURE est_counters clipped input parts {clipped}, SATURATION {saturated}, NO_PILOT {no_pilot}")
    print(f"ser run time {time.time() - started:.0f} s wall, {cpu:.0f} s CPU in {args.jobs} workers")
    if args.save:
        np.savez(args.save, grid=np.array(grid), estimated=errors["estimated"], true=errors["true"],
                 per_packet=per_packet)
    passed = passed and (slope_off_missed or not slope_off_grid)
    verdict = "PASSED" if passed else "FAILED"
    slope_off_verdict = ("not run" if not slope_off_grid else "misses" if slope_off_missed else "does not miss")
    print(f"TEST {verdict} (gap {gap:.3f} dB at SER 1e-2, target {TARGET_GAP_DB} dB; slope tracking off "
          f"{slope_off_verdict})")
    return 0 if passed else 1


def command_sweep(args):
    packets = args.packets or SWEEP_PACKETS
    n_data = args.symbols or DATA_SYMBOLS
    snr_db = args.snr[0] if args.snr else SWEEP_SNR_DB
    settings = args.gains.split() if args.gains else SWEEP_GAINS.split()
    tones = len(dh_est_packets.ToneMap().data_tones)
    impairments = impairments_of(args)
    print(f"LOOP_GAIN sweep at {snr_db:g} dB: {packets} packets of {n_data} data symbols, {describe_impairments(args)}, "
          f"phase left on the data tones after rotation{', with the 16-QAM SER' if args.with_ser else ''}")
    started = time.time()
    jobs = [(index, snr_db, parse_gain(setting), n_data, args.impair_training, args.with_ser, impairments)
            for setting in settings for index in range(packets)]
    with make_pool(args) as pool:
        results = pool.map(sweep_job, jobs, chunksize=1)
    for number, setting in enumerate(settings):
        chosen = results[number * packets:(number + 1) * packets]
        rms = math.sqrt(np.mean([result[0] ** 2 for result in chosen]))
        worst = max(result[1] for result in chosen)
        ser = ""
        if args.with_ser:
            ser = f", SER {sum(result[2] for result in chosen) / (packets * n_data * tones * N_ANT):.5f}"
        e0 = max(result[3] for result in chosen)
        e1 = max(result[4] for result in chosen)
        print(f"MEASURE est_loop_gain {setting}: phase left rms {rms:.2f} deg, largest {worst:.1f} deg; largest loop "
              f"residual e0 {e0:.1f} deg, e1 at the outermost pilot {e1:.1f} deg{ser}")
    print(f"sweep run time {time.time() - started:.0f} s")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    commands = parser.add_subparsers(dest="command", required=True)
    for name in ("mse", "ser", "sweep"):
        command = commands.add_parser(name)
        command.add_argument("--library", required=True, help="shared library of the bit-exact models")
        command.add_argument("--jobs", type=int, default=3)
        command.add_argument("--packets", type=int)
        command.add_argument("--symbols", type=int, help=f"data symbols per packet (default {DATA_SYMBOLS})")
        command.add_argument("--impair-training", action="store_true",
                             help="start the impairments at the first training symbol")
        command.add_argument("--snr", type=float, action="append", help="SNR point in dB (repeatable)")
        command.add_argument("--cfo-deg", type=float, default=dh_est_packets.CFO_STEP_DEG)
        command.add_argument("--sfo-ppm", type=float, default=dh_est_packets.SFO_PPM)
        command.add_argument("--walk-deg", type=float, default=dh_est_packets.WALK_RMS_DEG)
        if name == "ser":
            command.add_argument("--grid", help="comma-separated SNR points in dB")
            command.add_argument("--modulation", choices=tuple(MODULATIONS), default="16qam")
            command.add_argument("--loop-gain", help="phase,slope rate shifts (default the reset value)")
            command.add_argument("--slope-off-snr", help="comma-separated SNR points of the CTRL.SLOPE clear run")
            command.add_argument("--slope-off-packets", type=int)
            command.add_argument("--save", help="npz file for the error counts")
        if name == "sweep":
            command.add_argument("--gains", help="space-separated phase,slope shift pairs")
            command.add_argument("--with-ser", action="store_true")
    args = parser.parse_args()
    handlers = {"mse": command_mse, "ser": command_ser, "sweep": command_sweep}
    try:
        load(args.library)
        return handlers[args.command](args)
    except (OSError, RuntimeError, ValueError) as error:
        print(f"ERROR: {error}")
        print("TEST FAILED (the measurement could not run)")
        return 1


if __name__ == "__main__":
    sys.exit(main())
