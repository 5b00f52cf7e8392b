#!/usr/bin/env python3
"""Independent record checks with floating point, NumPy and zlib."""

import argparse
import math
import sys
import zlib

import numpy as np

RECORD_BEATS = 57
CAND_BEATS = 48
BEAT_SUMS = 49
BEAT_STATUS = 50
BEAT_JETS = 51
BEAT_EVENT_SUMS = 53
BEAT_ISO = 54
BEAT_TAU = 55
RECORD_VERSION = 0x17

NUM_JETS = 8
JETS_PER_BEAT = 4
JET_DELTA_CLAMP = 511
JET_SETTINGS_RESET = (20, 65536)
HT_SETTINGS_RESET = (120, 2047)

# Jet energy calibration: JET_CAL_ENABLE and JET_CAL_SHIFT after reset, the factor of 1.0,
# the bins and the fields of a table word
JET_CAL_RESET = (0, 5)
JET_CAL_ONE = 1024
JET_CAL_FRACTION = 10
JET_CAL_ETA_BINS = 16
JET_CAL_PT_BINS = 32
JET_CAL_ETA_SHIFT = 7
JET_CAL_WORDS = 256
JET_CAL_ODD_LSB = 16
FACTOR_MASK = 0xFFF

# ISO_E_PT, ISO_G_PT, ISO_TAU_PT, ISO_EG_CONE_DR2, ISO_EG_INNER_DR2, ISO_TAU_CONE_DR2 and
# ISO_TAU_INNER_DR2 after reset
ISO_SETTINGS_RESET = (40, 40, 60, 36864, 64, 65536, 4096)
NUM_ISO = 8
ISO_SUM_MAX = 65535
ISO_KINDS = {1: "electron", 2: "photon", 3: "tau"}

# TAU_SIGNAL_DR2, TAU_PI0_PT and TAU_ISO_REL after reset
TAU_SETTINGS_RESET = (4096, 10, 32)
NUM_TAUS = 2
TAU_ISO_ONE = 128
TAU_PRONGS_MAX = 7
TAU_MODES = ("one prong", "one prong pi0", "three prongs", "other")
TAU_FIELDS = (("pt", 0, 16), ("pt_ovf", 16, 1), ("prongs", 17, 3), ("mode", 20, 2),
              ("isolated", 22, 1), ("sat", 23, 1), ("photon_pt", 24, 16), ("photon_ovf", 40, 1),
              ("slot", 41, 7), ("eta", 48, 12), ("phi", 60, 12), ("iso", 72, 16),
              ("reserved", 88, 40))

SUM_XY_MAX = (1 << 24) - 1
SUM_XY_MIN = -(1 << 24)
SUM_PT_MAX = (1 << 24) - 1
HT_XY_MAX = (1 << 26) - 1
HT_XY_MIN = -(1 << 26)
HT_PT_MAX = (1 << 26) - 1
MAG_MAX = 65535
WEIGHT_ONE = 128
CTYPE_CHARGED = 1
CTYPE_NEUTRAL = 2
CTYPE_MUON = 3
NUM_NEUTRAL_SLOTS = 40

# Header fields an empty record keeps: slot, empty, dropped_records, chain_pos, version
EMPTY_HEADER_MASK = (0xFFFF << 16) | (1 << 33) | (0xFF << 40) | (0x7 << 48) | (0xFF << 56)
SUMS_LOST = 1 << 181
MERGED_PARTIAL = 1 << 178
HEAD = 1 << 180
PREV_TRUNCATED = 1 << 193

TOPN_BEATS = 18
TOPN_ENTRIES = 16
# Header fields an empty top-N record keeps: slot, empty, prev_truncated, dropped_records, version
TOPN_EMPTY_MASK = (0xFFFF << 16) | (1 << 33) | (1 << 35) | (0xFF << 48) | (0xFF << 56)
TOPN_HEADER_RESERVED = 0x7F << 41
TOPN_ENTRY_FIELDS = (("pt", 0, 14), ("eta", 14, 12), ("phi", 26, 12), ("z0", 38, 10),
                     ("charge", 48, 1), ("ctype", 49, 2), ("vertex", 51, 1), ("em", 52, 1),
                     ("sat", 53, 1), ("slot", 54, 7))
# Candidate bits of the same fields, in the order of TOPN_ENTRY_FIELDS without the slot
CANDIDATE_FIELDS = (("pt", 2, 14), ("eta", 16, 12), ("phi", 28, 12), ("z0", 40, 10),
                    ("charge", 50, 1), ("ctype", 0, 2), ("vertex", 116, 1), ("em", 117, 1),
                    ("sat", 99, 1))


def field(value, low, width, signed=False):
    result = (value >> low) & ((1 << width) - 1)
    if signed and result >> (width - 1):
        result -= 1 << width
    return result


def read_records(path):
    """Main records as (slot, beats, settings or None, line), top-N records as (slot, beats,
    member or None, line), the lines of the resets and the calibration tables, with the settings
    a J line gives and the line each record starts on.

    The dump holds one record after another. A record is a line "R <slot> <beats>" followed by
    one line per beat in hexadecimal, the trailer last. A line "J <jet_seed_pt> <jet_cone_dr2>
    <jets_lost> <ht_jet_pt> <ht_jet_eta> <pv_dz> <iso_e_pt> <iso_g_pt> <iso_tau_pt>
    <iso_eg_cone_dr2> <iso_eg_inner_dr2> <iso_tau_cone_dr2> <iso_tau_inner_dr2>
    <tau_signal_dr2> <tau_pi0_pt> <tau_iso_rel> <jet_cal_enable> <jet_cal_shift> <table>" in
    decimal may stand before the R line and applies to that record only. It can end after
    <jets_lost>, <ht_jet_eta>, <pv_dz>, <iso_tau_inner_dr2> or <tau_iso_rel>, and the settings
    it lacks take their reset values, except that a record without PV_DZ takes the vertex bits
    of its claimed muons as sent. A record without the calibration fields is checked with
    JET_CAL_ENABLE clear.

    <table> names a line "K <table> <word 0> ... <word 255>" earlier in the dump, which gives the
    256 words of the event's calibration table in hexadecimal, as a read of JET_CAL returns them.

    A top-N record is a line "T <slot> <beats>" followed by its 64-bit beats in the same way. The
    chain testbench adds the member's chain position as a fourth field, because the top-N header
    has none. A T line leaves a pending J line for the next R line.

    A line "X" marks a reset of the block, which loses the records still in flight.
    """
    records = []
    topn = []
    resets = []
    tables = {}
    settings = None
    with open(path) as handle:
        lines = iter(enumerate(handle, start=1))
        for number, line in lines:
            parts = line.split()
            if len(parts) in (4, 6, 7, 14, 17, 20) and parts[0] == "J":
                settings = tuple(int(part) for part in parts[1:])
                continue
            if len(parts) == JET_CAL_WORDS + 2 and parts[0] == "K":
                tables[int(parts[1])] = np.array([int(word, 16) for word in parts[2:]],
                                                 dtype=np.int64)
                continue
            if parts == ["X"]:
                resets.append(number)
                continue
            if len(parts) in (3, 4) and parts[0] == "T":
                beats = [int(next(lines)[1], 16) for _ in range(int(parts[2]))]
                member = int(parts[3]) if len(parts) == 4 else None
                topn.append((int(parts[1]), beats, member, number))
                continue
            if len(parts) != 3 or parts[0] != "R":
                raise ValueError(f"unexpected line {number}: {line.strip()}")
            count = int(parts[2])
            beats = [int(next(lines)[1], 16) for _ in range(count)]
            records.append((int(parts[1]), beats, settings, number))
            settings = None
    return records, topn, resets, tables


def candidate_slots(beats):
    """Fields of the 96 candidate slots: slot 2k is the lower half of beat k."""
    names = ("ctype", "pt", "eta", "phi", "z0", "weight", "px", "py", "sat", "claimed",
             "vertex", "em")
    slots = {name: np.zeros(2 * CAND_BEATS, dtype=np.int64) for name in names}
    for beat_index, beat in enumerate(beats[1:1 + CAND_BEATS]):
        for half in range(2):
            cand = field(beat, 128 * half, 128)
            slot = 2 * beat_index + half
            slots["ctype"][slot] = field(cand, 0, 2)
            slots["pt"][slot] = field(cand, 2, 14)
            slots["z0"][slot] = field(cand, 40, 10, True)
            slots["weight"][slot] = field(cand, 51, 8)
            slots["claimed"][slot] = field(cand, 101, 1)
            slots["vertex"][slot] = field(cand, 116, 1)
            slots["em"][slot] = field(cand, 117, 1)
            slots["eta"][slot] = field(cand, 16, 12, True)
            slots["phi"][slot] = field(cand, 28, 12)
            slots["px"][slot] = field(cand, 59, 16, True)
            slots["py"][slot] = field(cand, 75, 16, True)
            slots["sat"][slot] = field(cand, 99, 1)
    return slots


def distance2(slots, seed):
    """dR2 of every slot to the seed, each difference clamped to 511."""
    deta = np.minimum(np.abs(slots["eta"] - slots["eta"][seed]), JET_DELTA_CLAMP)
    dphi = (slots["phi"] - slots["phi"][seed] + 2048) % 4096 - 2048
    dphi = np.minimum(np.abs(dphi), JET_DELTA_CLAMP)
    return deta * deta + dphi * dphi


def cluster_jets(slots, seed_pt, cone_dr2):
    """Seeded-cone jets in the order formed, each a dict of its exact fields."""
    pt = slots["pt"]
    free = np.ones(pt.size, dtype=bool)
    jets = []
    while len(jets) < NUM_JETS:
        seeds = free & (pt >= seed_pt)
        if not seeds.any():
            break
        # argmax takes the first of equal values, so ties go to the lower slot
        seed = int(np.argmax(np.where(seeds, pt, -1)))
        members = free & (pt > 0) & (distance2(slots, seed) < cone_dr2)
        members[seed] = True
        free &= ~members
        jets.append({
            "pt": int(pt[members].sum()),
            "px": int(slots["px"][members].sum()),
            "py": int(slots["py"][members].sum()),
            "eta": int(slots["eta"][seed]),
            "phi": int(slots["phi"][seed]),
            "members": int(members.sum()),
            "sat": int(slots["sat"][members].any()),
        })
    return jets


def calibrate(jets, calibration):
    """Calibrated pT, px and py of each jet with the factor of its bins, in record order.

    The exact sums move to raw_pt, raw_px and raw_py. The factor is 1024 when calibration is
    off. A stable sort keeps the jet formed first ahead on equal calibrated pT, pT 0 included.
    """
    enable, shift, table = calibration
    if not jets:
        return []
    eta = np.array([jet["eta"] for jet in jets], dtype=np.int64)
    raw = {name: np.array([jet[name] for jet in jets], dtype=np.int64)
           for name in ("pt", "px", "py")}
    if enable:
        eta_bin = np.minimum(np.abs(eta) >> JET_CAL_ETA_SHIFT, JET_CAL_ETA_BINS - 1)
        pt_bin = np.minimum(raw["pt"] >> shift, JET_CAL_PT_BINS - 1)
        words = table[eta_bin * (JET_CAL_PT_BINS // 2) + (pt_bin >> 1)]
        factor = np.where(pt_bin & 1, words >> JET_CAL_ODD_LSB, words) & FACTOR_MASK
    else:
        factor = np.full(len(jets), JET_CAL_ONE, dtype=np.int64)
    # NumPy shifts signed integers arithmetically, so a half rounds up for either sign
    half = 1 << (JET_CAL_FRACTION - 1)
    calibrated = {name: (values * factor + half) >> JET_CAL_FRACTION
                  for name, values in raw.items()}
    result = []
    for index, jet in enumerate(jets):
        jet = dict(jet, factor=int(factor[index]))
        for name in ("pt", "px", "py"):
            jet["raw_" + name] = jet[name]
            jet[name] = int(calibrated[name][index])
        result.append(jet)
    return sorted(result, key=lambda jet: -jet["pt"])


def record_jets(beats):
    """Jet fields as the record's jet beats carry them, all eight entries."""
    jets = []
    for index in range(NUM_JETS):
        beat = beats[BEAT_JETS + index // JETS_PER_BEAT]
        value = field(beat, 64 * (index % JETS_PER_BEAT), 64)
        jets.append({
            "pt": field(value, 0, 16),
            "eta": field(value, 16, 12, True),
            "phi": field(value, 28, 12),
            "members": field(value, 40, 7),
            "sat": field(value, 47, 1),
            "pt_ovf": field(value, 48, 1),
            "factor": field(value, 49, 12),
            "reserved": field(value, 61, 3),
        })
    return jets


def check_jets(slot, beats, seed_pt, cone_dr2, lost, calibration):
    """Compare the jet beats with jets formed again from the candidate beats and calibrated."""
    locked = field(beats[0], 32, 1)
    formed = cluster_jets(candidate_slots(beats), seed_pt, cone_dr2) if locked else []
    formed = calibrate(formed, calibration)
    shown = [] if lost else formed
    failures = []
    for index, seen in enumerate(record_jets(beats)):
        expected = {"pt": 0, "eta": 0, "phi": 0, "members": 0, "sat": 0, "pt_ovf": 0,
                    "factor": 0, "reserved": 0}
        if index < len(shown):
            jet = shown[index]
            expected.update(pt=min(jet["pt"], 65535), eta=jet["eta"], phi=jet["phi"],
                            members=jet["members"], sat=jet["sat"], pt_ovf=int(jet["pt"] > 65535),
                            factor=jet["factor"])
        for name, value in expected.items():
            if seen[name] != value:
                failures.append(f"slot {slot}: jet {index} {name} is {seen[name]}, "
                                f"expected {value}")
    return formed, failures


def iso_seeds(slots, settings):
    """Seed slot of each of the eight entries, or None, with the entry's kind and bounds."""
    e_pt, g_pt, tau_pt, eg_cone, eg_inner, tau_cone, tau_inner = settings
    ctype, pt, em, vertex = slots["ctype"], slots["pt"], slots["em"], slots["vertex"]
    charged = (ctype == CTYPE_CHARGED) & (vertex == 1)
    kinds = (
        (1, charged & (em == 1) & (pt >= e_pt), 3, eg_inner, eg_cone),
        (2, (ctype == CTYPE_NEUTRAL) & (em == 1) & (pt >= g_pt), 3, eg_inner, eg_cone),
        (3, charged & (em == 0) & (pt >= tau_pt), 2, tau_inner, tau_cone),
    )
    entries = []
    for kind, chosen, quota, inner, cone in kinds:
        seeds = [int(seed) for seed in np.flatnonzero(chosen)[:quota]]
        seeds += [None] * (quota - len(seeds))
        entries += [(seed, kind, inner, cone) for seed in seeds]
    return entries


def iso_entries(slots, settings):
    """Expected isolation entries as (sum, ovf, slot, kind), all zero where no seed."""
    expected = []
    for seed, kind, inner, cone in iso_seeds(slots, settings):
        if seed is None:
            expected.append((0, 0, 0, 0))
            continue
        dr2 = distance2(slots, seed)
        inside = (slots["pt"] > 0) & (dr2 >= inner) & (dr2 < cone)
        inside[seed] = False
        exact = int(slots["pt"][inside].sum())
        expected.append((min(exact, ISO_SUM_MAX), int(exact > ISO_SUM_MAX), seed, kind))
    return expected


def check_iso(slot, beats, settings, shown):
    """Compare the isolation beat with the sums formed again from the candidate beats."""
    failures = []
    expected = iso_entries(candidate_slots(beats), settings) if shown else [(0, 0, 0, 0)] * NUM_ISO
    names = ("sum", "ovf", "slot", "kind")
    for index, wanted in enumerate(expected):
        value = field(beats[BEAT_ISO], 32 * index, 32)
        seen = (field(value, 0, 16), field(value, 16, 1), field(value, 17, 7), field(value, 24, 2))
        for name, got, want in zip(names, seen, wanted):
            if got != want:
                failures.append(f"slot {slot}: isolation entry {index} {name} is {got}, "
                                f"expected {want}")
        if field(value, 26, 6):
            failures.append(f"slot {slot}: isolation entry {index} has reserved bits set")
    return [entry for entry in expected if entry[3]], failures


def tau_values(slots, iso_settings, tau_settings):
    """Expected fields of both taus, all zero where the isolation has no tau seed."""
    signal_dr2, pi0_pt, iso_rel = tau_settings
    ctype, pt = slots["ctype"], slots["pt"]
    prong = (ctype == CTYPE_CHARGED) & (slots["vertex"] == 1)
    photon = (ctype == CTYPE_NEUTRAL) & (slots["em"] == 1)
    seeds = [seed for seed, kind, _, _ in iso_seeds(slots, iso_settings) if kind == 3]
    taus = []
    for seed in seeds:
        value = {name: 0 for name, _, _ in TAU_FIELDS}
        if seed is None:
            taus.append((value, None))
            continue
        dr2 = distance2(slots, seed)
        inside = (pt > 0) & (dr2 < signal_dr2)
        members = inside & (prong | photon)
        exact_pt = int(pt[members].sum())
        prongs = int((members & prong).sum())
        photon_pt = int(pt[members & photon].sum())

        # Isolation sum of the same seed with the tau bounds, before saturation
        _, _, _, _, _, tau_cone, tau_inner = iso_settings
        around = (pt > 0) & (dr2 >= tau_inner) & (dr2 < tau_cone)
        around[seed] = False
        iso = int(pt[around].sum())

        if prongs == 1:
            mode = 1 if photon_pt >= pi0_pt else 0
        else:
            mode = 2 if prongs == 3 else 3
        value.update(pt=min(exact_pt, 65535), pt_ovf=int(exact_pt > 65535),
                     prongs=min(prongs, TAU_PRONGS_MAX), mode=mode,
                     isolated=int(TAU_ISO_ONE * iso <= iso_rel * exact_pt),
                     sat=int(slots["sat"][members].any()), photon_pt=min(photon_pt, 65535),
                     photon_ovf=int(photon_pt > 65535), slot=seed,
                     eta=int(slots["eta"][seed]) & 0xFFF, phi=int(slots["phi"][seed]),
                     iso=min(iso, ISO_SUM_MAX))
        near = inside & ~members
        taus.append((value, {"members": members, "near": int(near.sum()),
                             "edge": TAU_ISO_ONE * iso == iso_rel * exact_pt}))
    return taus


def check_taus(slot, beats, iso_settings, tau_settings, shown):
    """Compare the tau beat with taus formed again from the candidate beats, and each tau's
    seed with the isolation's tau entry."""
    failures = []
    if shown:
        taus = tau_values(candidate_slots(beats), iso_settings, tau_settings)
    else:
        taus = [({name: 0 for name, _, _ in TAU_FIELDS}, None)] * NUM_TAUS
    for index, (wanted, _) in enumerate(taus):
        value = field(beats[BEAT_TAU], 128 * index, 128)
        for name, low, width in TAU_FIELDS:
            got = field(value, low, width)
            if got != wanted[name]:
                failures.append(f"slot {slot}: tau {index} {name} is {got}, "
                                f"expected {wanted[name]}")
        entry = field(beats[BEAT_ISO], 32 * (NUM_ISO - NUM_TAUS + index), 32)
        if field(entry, 24, 2) == 3 and (field(value, 41, 7) != field(entry, 17, 7) or
                                         field(value, 72, 16) != field(entry, 0, 16)):
            failures.append(f"slot {slot}: tau {index} seed slot or iso differs from its "
                            f"isolation entry")
    return [found for _, found in taus if found is not None], \
        [wanted for wanted, found in taus if found is not None], failures


def check_em(slot, slots):
    """The em bit sits only on charged and neutral candidates, and a charged one needs an em
    cluster in the record to have linked to."""
    failures = []
    em = slots["em"] == 1
    ctype = slots["ctype"]
    for index in np.flatnonzero(em & ((ctype == 0) | (ctype == CTYPE_MUON))):
        failures.append(f"slot {slot}: candidate slot {index} of ctype {ctype[index]} "
                        f"(claimed {slots['claimed'][index]}) has em set")
    charged_em = em & (ctype == CTYPE_CHARGED)
    neutral_em = em & (ctype == CTYPE_NEUTRAL)
    if charged_em.any() and not neutral_em.any():
        failures.append(f"slot {slot}: {int(charged_em.sum())} charged candidates have em set, "
                        f"but no neutral candidate does")
    return int(charged_em.sum()), int(neutral_em.sum()), failures


def ht_sums(jets, ht_jet_pt, ht_jet_eta):
    """HT, px and py over the calibrated jets that pass both HT settings."""
    chosen = [jet for jet in jets if jet["pt"] >= ht_jet_pt and abs(jet["eta"]) <= ht_jet_eta]
    return (sum(jet["pt"] for jet in chosen), sum(jet["px"] for jet in chosen),
            sum(jet["py"] for jet in chosen), len(chosen))


def angle_error(angle, x, y):
    reference = math.atan2(y, x) / (2 * math.pi) * 4096
    return abs((angle - reference + 2048) % 4096 - 2048)


def check_polar(name, slot, px, py, mag, angle, overflow, worst):
    """Magnitude and angle of the vector (-px, -py) against hypot and atan2."""
    failures = []
    hypot = math.hypot(px, py)
    if px or py:
        error = angle_error(angle, -px, -py)
        worst["angle"] = max(worst["angle"], error)
        if error > 2:
            failures.append(f"slot {slot}: {name} angle {angle} for ({px}, {py})")
    elif angle != 0:
        failures.append(f"slot {slot}: {name} angle {angle} for a zero sum")
    if overflow:
        if mag != MAG_MAX or hypot < MAG_MAX / 1.0127 - 1:
            failures.append(f"slot {slot}: {name} magnitude overflow flag with hypot {hypot:.1f}")
    else:
        # Error in units of the bound, 1.0 at the bound itself
        worst["magnitude"] = max(worst["magnitude"], abs(mag - hypot) / (0.0127 * hypot + 1))
        if abs(mag - hypot) > 0.0127 * hypot + 1:
            failures.append(f"slot {slot}: {name} magnitude {mag} against hypot {hypot:.1f}")
    return failures


def check_event_sums(slot, beats, jets, ht_settings, lost, worst):
    """HT of the event-sums beat against the jets, and the MHT against floating point."""
    failures = []
    sums = beats[BEAT_SUMS]
    event_sums = beats[BEAT_EVENT_SUMS]
    merged = (field(event_sums, 0, 24), field(event_sums, 49, 25, True),
              field(event_sums, 24, 25, True))
    mag = field(event_sums, 74, 16)
    angle = field(event_sums, 90, 12)
    overflow = field(event_sums, 102, 1)
    saturated = field(event_sums, 103, 1)
    local_ht = field(event_sums, 104, 24)

    # Local HT from the jets formed again, unless the testbench removed the jets
    ht, px, py, count = ht_sums(jets, *ht_settings)
    if not lost:
        if local_ht != ht:
            failures.append(f"slot {slot}: local HT {local_ht}, the {count} HT jets add up "
                            f"to {ht}")
        if sums & HEAD or not sums & MERGED_PARTIAL:
            if merged != (ht, px, py):
                failures.append(f"slot {slot}: merged HT sums {merged} without a partial, "
                                f"local HT sums are {(ht, px, py)}")
            if saturated:
                failures.append(f"slot {slot}: ht_saturated without a partial")

    # ht_saturated says that a merged HT field of the record sits at its limit. The MHT comes
    # from the full sums, so a saturated px or py field leaves only the magnitude overflow to
    # check. Calibrated HT can pass the candidate sum, so the two are not compared.
    limits = (merged[0] == SUM_PT_MAX, merged[1] in (SUM_XY_MAX, SUM_XY_MIN),
              merged[2] in (SUM_XY_MAX, SUM_XY_MIN))
    if saturated and not any(limits):
        failures.append(f"slot {slot}: ht_saturated with merged HT sums {merged}")
    if saturated and (limits[1] or limits[2]):
        if not overflow or mag != MAG_MAX:
            failures.append(f"slot {slot}: MHT magnitude {mag} without overflow beside "
                            f"saturated merged HT sums {merged}")
        return count, failures, 1

    failures += check_polar("MHT", slot, merged[1], merged[2], mag, angle, overflow, worst)
    return count, failures, 0


def vertex_slots(slots, vtx_z0, pv_dz):
    """Slots that enter the track sums, and the claimed muons the window test skipped."""
    charged = (slots["ctype"] == CTYPE_CHARGED) & (slots["weight"] == WEIGHT_ONE)
    claimed_muons = (slots["ctype"] == CTYPE_MUON) & (slots["claimed"] == 1)
    if pv_dz is None:
        return charged | (claimed_muons & (slots["vertex"] == 1)), int(claimed_muons.sum())
    window = np.abs(slots["z0"] - vtx_z0) <= pv_dz
    return charged | (claimed_muons & window), 0


def check_tracks(slot, beats, pv_dz, worst):
    """Vertex bits, track sums and track MET from the record's own candidates."""
    failures = []
    slots = candidate_slots(beats)
    vtx_z0 = field(beats[0], 64, 10, True)
    vertex, skipped = vertex_slots(slots, vtx_z0, pv_dz)

    # Compare the vertex bit of every slot, and the weight of every charged candidate
    for index in np.flatnonzero(slots["vertex"] != vertex):
        failures.append(f"slot {slot}: candidate slot {index} (ctype {slots['ctype'][index]}, "
                        f"claimed {slots['claimed'][index]}, z0 {slots['z0'][index]}, weight "
                        f"{slots['weight'][index]}) has vertex {slots['vertex'][index]}, "
                        f"expected {int(vertex[index])} with vtx_z0 {vtx_z0}" +
                        ("" if pv_dz is None else f" and PV_DZ {pv_dz}"))
    if pv_dz is not None:
        charged = slots["ctype"] == CTYPE_CHARGED
        window = np.abs(slots["z0"] - vtx_z0) <= pv_dz
        expected_weight = np.where(window, WEIGHT_ONE, 0)
        for index in np.flatnonzero(charged & (slots["weight"] != expected_weight)):
            failures.append(f"slot {slot}: charged slot {index} z0 {slots['z0'][index]} has "
                            f"weight {slots['weight'][index]} with vtx_z0 {vtx_z0} and PV_DZ "
                            f"{pv_dz}")

    # Form the local track sums
    pt = int(slots["pt"][vertex].sum())
    px = int(slots["px"][vertex].sum())
    py = int(slots["py"][vertex].sum())

    sums = beats[BEAT_SUMS]
    event_sums = beats[BEAT_EVENT_SUMS]
    merged = (field(event_sums, 128, 24), field(event_sums, 177, 25, True),
              field(event_sums, 152, 25, True))
    mag = field(event_sums, 202, 16)
    angle = field(event_sums, 218, 12)
    overflow = field(event_sums, 230, 1)
    saturated = field(event_sums, 231, 1)
    local_pt = field(event_sums, 232, 24)

    if local_pt != pt:
        failures.append(f"slot {slot}: local track sum {local_pt}, the {int(vertex.sum())} "
                        f"vertex candidates add up to {pt}")
    if sums & HEAD or not sums & MERGED_PARTIAL:
        if merged != (pt, px, py):
            failures.append(f"slot {slot}: merged track sums {merged} without a partial, "
                            f"local track sums are {(pt, px, py)}")
        if saturated:
            failures.append(f"slot {slot}: trk_saturated without a partial")

    failures += check_polar("track MET", slot, merged[1], merged[2], mag, angle, overflow, worst)
    return int(vertex.sum()), skipped, failures


def check_empty(slot, beats):
    """An empty record carries its slot and the fixed fields only."""
    failures = []
    sent = beats[:-1]
    if sent[0] & ~EMPTY_HEADER_MASK or field(sent[0], 56, 8) != RECORD_VERSION:
        failures.append(f"slot {slot}: empty record header {sent[0]:064x}")
    for index, beat in enumerate(sent[1:], start=1):
        allowed = PREV_TRUNCATED if index == BEAT_STATUS else 0
        if beat & ~allowed:
            failures.append(f"slot {slot}: empty record beat {index} is not zero")
    return failures


def topn_entry(beat):
    return {name: field(beat, low, width) for name, low, width in TOPN_ENTRY_FIELDS}


def check_topn_entry(label, index, entry, beat):
    """An entry that is listed holds a candidate of the kind its slot allows."""
    failures = []
    kind = entry["ctype"]
    if entry["pt"] == 0 or kind == 0:
        failures.append(f"{label}: top-N entry {index} has pt {entry['pt']} and ctype {kind}")
    if field(beat, 61, 3):
        failures.append(f"{label}: top-N entry {index} has reserved bits set")
    if entry["slot"] >= 2 * CAND_BEATS:
        failures.append(f"{label}: top-N entry {index} names slot {entry['slot']}")

    # Charged slots are even, neutral slots odd below the muon beats, muon slots odd from there
    muon_slots = entry["slot"] % 2 and entry["slot"] >= 2 * NUM_NEUTRAL_SLOTS
    allowed = {CTYPE_CHARGED: entry["slot"] % 2 == 0,
               CTYPE_NEUTRAL: entry["slot"] % 2 == 1 and not muon_slots,
               CTYPE_MUON: bool(muon_slots)}
    if kind in allowed and not allowed[kind]:
        failures.append(f"{label}: top-N entry {index} of ctype {kind} names slot {entry['slot']}")
    if kind == CTYPE_NEUTRAL and (entry["z0"] or entry["charge"] or entry["vertex"]):
        failures.append(f"{label}: top-N entry {index} is neutral with z0, charge or vertex set")
    if kind == CTYPE_MUON and entry["em"]:
        failures.append(f"{label}: top-N entry {index} is a muon with em set")
    return failures


def check_topn_record(label, beats):
    """Checks that need only the top-N record itself. Returns the record's state and failures."""
    failures = []
    sent = len(beats) - 1
    trailer = beats[-1]
    state = {"sent": sent, "truncated": field(trailer, 32, 1), "empty": 0, "entries": 0,
             "whole": False, "header": None}
    if sent < 1 or sent > TOPN_BEATS - 1:
        failures.append(f"{label}: top-N record of {len(beats)} beats")
        if sent < 1:
            return state, failures

    # Trailer
    payload = b"".join(beat.to_bytes(8, "little") for beat in beats[:-1])
    if field(trailer, 0, 32) != zlib.crc32(payload):
        failures.append(f"{label}: top-N CRC {field(trailer, 0, 32):08x} differs from zlib "
                        f"{zlib.crc32(payload):08x}")
    if field(trailer, 33, 5) != sent or (sent != TOPN_BEATS - 1 and not state["truncated"]):
        failures.append(f"{label}: top-N trailer counts {field(trailer, 33, 5)} beats with "
                        f"truncated {state['truncated']}, {sent} were sent")
    if field(trailer, 38, 26):
        failures.append(f"{label}: top-N trailer reserved bits set")
    state["whole"] = sent == TOPN_BEATS - 1 and not state["truncated"]

    # Header
    header = beats[0]
    state["header"] = header
    if field(header, 56, 8) != RECORD_VERSION:
        failures.append(f"{label}: top-N version {field(header, 56, 8):#x}")
    if header & TOPN_HEADER_RESERVED:
        failures.append(f"{label}: top-N header reserved bits set")
    listed = beats[1:-1]
    if field(header, 33, 1):
        state["empty"] = 1
        if header & ~TOPN_EMPTY_MASK:
            failures.append(f"{label}: empty top-N header {header:016x}")
        for index, beat in enumerate(listed):
            if beat:
                failures.append(f"{label}: empty top-N record has entry {index} {beat:016x}")
        return state, failures
    count = field(header, 36, 5)
    state["entries"] = count
    if count > TOPN_ENTRIES:
        failures.append(f"{label}: top-N header lists {count} entries")
    if not field(header, 32, 1) and (count or field(header, 0, 16)):
        failures.append(f"{label}: unlocked top-N record with event {field(header, 0, 16)} and "
                        f"{count} entries")

    # Entries in descending pt, ties to the lower slot, then zero
    previous = None
    seen = set()
    for index, beat in enumerate(listed):
        if index >= count:
            if beat:
                failures.append(f"{label}: unused top-N entry {index} is {beat:016x}")
            continue
        entry = topn_entry(beat)
        failures += check_topn_entry(label, index, entry, beat)
        if entry["slot"] in seen:
            failures.append(f"{label}: top-N slot {entry['slot']} listed twice")
        seen.add(entry["slot"])
        if previous and (entry["pt"], -entry["slot"]) >= (previous["pt"], -previous["slot"]):
            failures.append(f"{label}: top-N entry {index} (pt {entry['pt']}, slot "
                            f"{entry['slot']}) out of order after pt {previous['pt']}, slot "
                            f"{previous['slot']}")
        previous = entry
    return state, failures


def hardest_slots(beats):
    """Entries of the 16 candidate slots of a main record with the highest pt, ties to the lower
    slot, leaving out every slot whose pt is 0."""
    rows = []
    for beat in beats[1:1 + CAND_BEATS]:
        for half in range(2):
            cand = field(beat, 128 * half, 128)
            rows.append([field(cand, low, width) for _, low, width in CANDIDATE_FIELDS])
    table = np.array(rows, dtype=np.int64)
    slot = np.arange(2 * CAND_BEATS)
    order = np.lexsort((slot, -table[:, 0]))
    order = order[table[order, 0] > 0][:TOPN_ENTRIES]
    names = [name for name, _, _ in CANDIDATE_FIELDS]
    return [dict(zip(names, (int(value) for value in table[index])), slot=int(index))
            for index in order]


def compare_topn(label, beats, main):
    """The top-N record against the main record of its slot. Returns the entries compared."""
    failures = []
    header = beats[0]
    main_header = main[0]
    for name, low, width in (("locked", 32, 1), ("event_num", 0, 16), ("bank", 34, 1)):
        if field(header, low, width) != field(main_header, low, width):
            failures.append(f"{label}: top-N {name} {field(header, low, width)}, main record has "
                            f"{field(main_header, low, width)}")
    expected = hardest_slots(main)
    if field(header, 36, 5) != len(expected):
        failures.append(f"{label}: top-N lists {field(header, 36, 5)} entries, the main record "
                        f"has {len(expected)} candidates with pt above 0")
    compared = 0
    for index, beat in enumerate(beats[1:-1][:len(expected)]):
        entry = topn_entry(beat)
        wanted = expected[index]
        differ = [name for name in wanted if entry[name] != wanted[name]]
        if differ:
            failures.append(f"{label}: top-N entry {index} differs in " + ", ".join(differ) +
                            f": {entry}, main record slot gives {wanted}")
        compared += 1
    return compared, failures


def topn_streams(records, topn):
    """Group both kinds of record by chain position when the top-N lines carry one."""
    keyed = any(member is not None for _, _, member, _ in topn)
    streams = {}
    for number, beats, _, line in records:
        key = field(beats[0], 48, 3) if keyed else None
        streams.setdefault(key, ([], []))[0].append((line, number, beats))
    for number, beats, member, line in topn:
        key = member if keyed else None
        streams.setdefault(key, ([], []))[1].append((line, number, beats))
    return keyed, streams


def split_runs(mains, tops, resets):
    """Run of every main and top-N record of one stream pair, and the runs a reset ended.

    Trailers are written to the dump in the order they are accepted, and every record of a run
    leaves before the first record of the next, so a run ends at a reset line or where the slot
    count of either stream goes back.
    """
    marks = sorted([(line, 0, index) for index, (line, _, _) in enumerate(mains)] +
                   [(line, 1, index) for index, (line, _, _) in enumerate(tops)] +
                   [(line, 2, None) for line in resets])
    runs = ([0] * len(mains), [0] * len(tops))
    ended_by_reset = set()
    run = 0
    last = [None, None]
    for _, kind, index in marks:
        if kind == 2:
            if last != [None, None]:
                ended_by_reset.add(run)
                run += 1
                last = [None, None]
            continue
        number = (mains, tops)[kind][index][1]
        if last[kind] is not None and number <= last[kind]:
            run += 1
            last = [None, None]
        last[kind] = number
        runs[kind][index] = run
    return runs, ended_by_reset


def main_cut_flags(beats):
    """Truncated flag of a main record, and its prev_truncated, or None without a status beat."""
    previous = field(beats[BEAT_STATUS], 193, 1) if len(beats) - 1 > BEAT_STATUS else None
    return field(beats[-1], 32, 1), previous


def topn_cut_flags(beats):
    """Truncated flag of a top-N record, and the prev_truncated of its header."""
    return field(beats[-1], 32, 1), field(beats[0], 35, 1)


def unpaired_text(kind, slots, other_kind):
    """Records of one stream whose slots have no record in the other stream, as a phrase."""
    if len(slots) == 1:
        return f"the {kind} record of slot {slots[0]} has no {other_kind} record"
    return (f"the {kind} records of slots " + ", ".join(str(slot) for slot in slots) +
            f" have no {other_kind} record")


def check_run_order(kind, records, other_kind, other_slots, suffix, reset_ended, counts):
    """Drop counts and cut flags of one stream in one run, against the records missing from it
    and the unpaired records of the other stream. Returns the failures."""
    failures = []
    drop_low = 40 if kind == "main" else 48
    cut_flags = main_cut_flags if kind == "main" else topn_cut_flags
    previous, previous_cut = -1, 0
    for number, beats in records:
        label = f"{kind} record of slot {number}{suffix}"
        dropped = field(beats[0], drop_low, 8)
        counts[f"{kind} drops"] += dropped
        missing = number - previous - 1
        unpaired = [slot for slot in range(previous + 1, number) if slot in other_slots]
        since = f"since slot {previous}" if previous >= 0 else "before it in its run"

        # Every slot of a run is active from slot 0 on, so none before the first record is idle
        saturated = dropped == 255 and missing >= 255
        if previous < 0 and missing != dropped and not saturated:
            failures.append(f"{label} starts a run after {missing} missing slots, of which "
                            f"{dropped} are counted dropped, so it was reordered or sent twice")
        elif dropped > missing:
            failures.append(f"{label} counts {dropped} dropped records {since}, but {missing} "
                            f"are missing")

        # A saturated count explains any number of missing records
        if len(unpaired) > dropped and dropped < 255:
            failures.append(unpaired_text(other_kind, unpaired, kind) +
                            f"{suffix}, and the {label} counts {dropped} dropped {since}")
        else:
            counts["explained by drops"] += len(unpaired)

        truncated, previous_flag = cut_flags(beats)
        if previous_flag is not None and previous_flag != previous_cut:
            failures.append(f"{label} has prev_truncated {previous_flag}, but the record of slot "
                            f"{previous} before it has truncated {previous_cut}" if previous >= 0
                            else f"{label} starts a run with prev_truncated set")
        previous, previous_cut = number, truncated

    # Only a reset explains records of the other stream past the last one of this stream,
    # because no later slot needs the storage of the last records of a run, so none is dropped
    late = sorted(slot for slot in other_slots if slot > previous)
    if late and reset_ended:
        counts["explained by reset"] += len(late)
    elif late:
        failures.append(unpaired_text(other_kind, late, kind) +
                        f"{suffix}, and no later {kind} record counts " +
                        ("it" if len(late) == 1 else "them") + " dropped")
    return failures


def check_topn(records, topn, resets):
    """Check every top-N record on its own, both streams' order, drop counts and cut flags, and
    every top-N record against its main record where both are whole."""
    failures = []
    counts = {"records": len(topn), "entries": 0, "empty": 0, "cut": 0, "unlocked": 0,
              "paired": 0, "compared": 0, "main empty": 0, "unpaired": 0, "mains unpaired": 0,
              "main drops": 0, "top-N drops": 0, "explained by drops": 0,
              "explained by reset": 0}
    keyed, streams = topn_streams(records, topn)
    for key, (mains, tops) in sorted(streams.items(), key=lambda item: -1 if item[0] is None
                                     else item[0]):
        if keyed and key is None:
            failures.append("top-N records without a chain position in a chain dump")
        member = f" at chain_pos {key}" if key is not None else ""
        (main_runs, top_runs), ended_by_reset = split_runs(mains, tops, resets)
        run_count = max(main_runs + top_runs, default=-1) + 1

        # Each top-N record on its own
        for line, number, beats in tops:
            label = f"top-N slot {number}{member}"
            state, record_failures = check_topn_record(label, beats)
            failures += record_failures
            counts["entries"] += min(state["entries"], max(state["sent"] - 1, 0))
            counts["empty"] += state["empty"]
            counts["cut"] += state["truncated"]
            header = state["header"]
            if header is not None:
                if field(header, 16, 16) != number:
                    failures.append(f"{label}: header slot {field(header, 16, 16)}")
                counts["unlocked"] += not state["empty"] and not field(header, 32, 1)

        whole_mains = 0
        paired = 0
        for run in range(run_count):
            suffix = member + (f" in run {run + 1}" if run_count > 1 else "")
            main_order = [(number, beats) for (_, number, beats), index in zip(mains, main_runs)
                          if index == run]
            top_order = [(number, beats) for (_, number, beats), index in zip(tops, top_runs)
                         if index == run and len(beats) > 1]
            main_of = dict(main_order)
            top_of = dict(top_order)

            # Records on one side only, each explained by a drop on the other side or a reset
            unpaired_tops = {number for number in top_of if number not in main_of}
            unpaired_mains = {number for number in main_of if number not in top_of}
            counts["unpaired"] += len(unpaired_tops)
            counts["mains unpaired"] += len(unpaired_mains)
            reset_ended = run in ended_by_reset
            failures += check_run_order("main", main_order, "top-N", unpaired_tops, suffix,
                                        reset_ended, counts)
            failures += check_run_order("top-N", top_order, "main", unpaired_mains, suffix,
                                        reset_ended, counts)

            # Compare each top-N record with the main record of its slot
            for number, beats in top_order:
                if number not in main_of:
                    continue
                label = f"top-N slot {number}{suffix}"
                main = main_of[number]
                paired += 1
                main_empty = field(main[0], 33, 1)
                if field(beats[0], 33, 1):
                    if not main_empty:
                        failures.append(f"{label}: empty top-N record, but its main record is "
                                        f"not empty")
                    continue
                if main_empty:
                    counts["main empty"] += 1
                    continue
                if len(main) != RECORD_BEATS or field(main[-1], 32, 1):
                    continue
                compared, compare_failures = compare_topn(label, beats, main)
                counts["paired"] += 1
                counts["compared"] += compared
                failures += compare_failures
            whole_mains += sum(1 for beats in main_of.values() if len(beats) == RECORD_BEATS and
                               not field(beats[-1], 32, 1) and not field(beats[0], 33, 1))

        # Fail a stream that never pairs, which a pairing stream of another member would hide
        if keyed and whole_mains and not paired:
            failures.append(f"chain_pos {key}: no top-N record pairs with any of its "
                            f"{whole_mains} whole main records")
    return counts, failures


def check(records, tables):
    failures = []
    candidates = 0
    counts = {"empty": 0, "sums lost": 0, "jets": 0, "jets lost": 0, "ht jets": 0,
              "calibrated": 0, "factors": 0, "zero pt": 0, "no calibration": 0,
              "mht unchecked": 0,
              "reset settings": 0, "reset ht settings": 0, "no pv_dz": 0, "vertex": 0,
              "window skipped": 0, "reset iso settings": 0, "iso entries": 0, "iso ovf": 0,
              "charged em": 0, "neutral em": 0, "whole": 0, "reset tau settings": 0, "taus": 0,
              "isolated taus": 0, "shared members": 0, "near non-members": 0, "tau iso edges": 0}
    modes = {name: 0 for name in TAU_MODES}
    kinds = {name: 0 for name in ISO_KINDS.values()}
    worst = {"px, py": 0.0, "MET": {"angle": 0.0, "magnitude": 0.0},
             "MHT": {"angle": 0.0, "magnitude": 0.0},
             "track MET": {"angle": 0.0, "magnitude": 0.0}}
    for number, beats, settings, _ in records:
        # Name the chain member too, because a chain dump interleaves eight of them
        position = field(beats[0], 48, 3)
        slot = f"{number} at chain_pos {position}" if position else number
        sent = len(beats) - 1
        trailer = beats[-1]
        if len(beats) > RECORD_BEATS:
            failures.append(f"slot {slot}: record of {len(beats)} beats")
        payload = b"".join(beat.to_bytes(32, "little") for beat in beats[:-1])
        if field(trailer, 0, 32) != zlib.crc32(payload):
            failures.append(f"slot {slot}: record CRC differs from zlib")
        # A record cut while its last beat before the trailer is on the bus has every beat
        # and the truncated flag, so only a shorter record must carry the flag
        truncated = field(trailer, 32, 1)
        if field(trailer, 33, 6) != sent or (sent != RECORD_BEATS - 1 and not truncated):
            failures.append(f"slot {slot}: trailer count or truncated flag wrong")
        if field(trailer, 39, 217):
            failures.append(f"slot {slot}: trailer reserved bits set")
        if field(beats[0], 33, 1):
            counts["empty"] += 1
            failures += check_empty(slot, beats)
            continue
        if field(beats[0], 56, 8) != RECORD_VERSION:
            failures.append(f"slot {slot}: version {field(beats[0], 56, 8):#x}")
        sums_lost = sent > BEAT_SUMS and beats[BEAT_SUMS] & SUMS_LOST
        if sums_lost:
            counts["sums lost"] += 1
            if beats[BEAT_SUMS] != SUMS_LOST:
                failures.append(f"slot {slot}: sums beat has fields beside sums_lost")
            if sent > BEAT_EVENT_SUMS and beats[BEAT_EVENT_SUMS]:
                failures.append(f"slot {slot}: event-sums beat not zero with sums_lost")
        if sent != RECORD_BEATS - 1:
            continue
        counts["whole"] += not truncated

        # Jets formed again from the record's own candidates
        if settings is None:
            counts["reset settings"] += 1
            settings = JET_SETTINGS_RESET + (0,)
        if len(settings) < 5:
            counts["reset ht settings"] += 1
            settings = settings + HT_SETTINGS_RESET
        seed_pt, cone_dr2, lost = settings[:3]
        counts["jets lost"] += lost

        # Calibration of the event's bank, off where the dump gives none
        if len(settings) < 19:
            counts["no calibration"] += 1
            calibration = (0, JET_CAL_RESET[1], None)
        elif settings[18] not in tables:
            failures.append(f"slot {slot}: calibration table {settings[18]} not in the dump")
            calibration = (0, JET_CAL_RESET[1], None)
        else:
            calibration = (settings[16], settings[17], tables[settings[18]])
        jets, jet_failures = check_jets(slot, beats, seed_pt, cone_dr2, lost, calibration)
        if not lost:
            counts["jets"] += len(jets)
            if calibration[0]:
                counts["calibrated"] += len(jets)
                counts["factors"] += sum(jet["factor"] != JET_CAL_ONE for jet in jets)
                counts["zero pt"] += sum(jet["pt"] == 0 for jet in jets)
        failures += jet_failures

        # Isolation sums from the same candidates, none without jets or lock
        if len(settings) < 13:
            counts["reset iso settings"] += 1
            iso_settings = ISO_SETTINGS_RESET
        else:
            iso_settings = settings[6:13]
        shown = field(beats[0], 32, 1) and not lost
        entries, iso_failures = check_iso(slot, beats, iso_settings, shown)
        counts["iso entries"] += len(entries)
        for entry in entries:
            kinds[ISO_KINDS[entry[3]]] += 1
            counts["iso ovf"] += entry[1]
        failures += iso_failures

        # Taus from the same candidates and seeds, none where the isolation beat is zero
        if len(settings) < 16:
            counts["reset tau settings"] += 1
            tau_settings = TAU_SETTINGS_RESET
        else:
            tau_settings = settings[13:16]
        found, taus, tau_failures = check_taus(slot, beats, iso_settings, tau_settings, shown)
        counts["taus"] += len(taus)
        for tau in taus:
            modes[TAU_MODES[tau["mode"]]] += 1
            counts["isolated taus"] += tau["isolated"]
        if len(found) == NUM_TAUS:
            counts["shared members"] += int((found[0]["members"] & found[1]["members"]).sum())
        counts["near non-members"] += sum(tau["near"] for tau in found)
        counts["tau iso edges"] += sum(tau["edge"] for tau in found)
        failures += tau_failures

        # Candidates that may carry em
        charged_em, neutral_em, em_failures = check_em(slot, candidate_slots(beats))
        counts["charged em"] += charged_em
        counts["neutral em"] += neutral_em
        failures += em_failures

        # Candidate momenta against floating point
        for beat in beats[1:1 + CAND_BEATS]:
            for half in range(2):
                cand = field(beat, 128 * half, 128)
                if field(cand, 0, 2) == 0:
                    continue
                candidates += 1
                pt = field(cand, 2, 14)
                phi = field(cand, 28, 12)
                px = field(cand, 59, 16, True)
                py = field(cand, 75, 16, True)
                angle = 2 * np.pi * phi / 4096
                error = max(abs(px - pt * np.cos(angle)), abs(py - pt * np.sin(angle)))
                worst["px, py"] = max(worst["px, py"], error)
                if error > 2:
                    failures.append(f"slot {slot}: candidate pt {pt} phi {phi} has "
                                    f"({px}, {py})")
        if sums_lost:
            continue

        # MET against atan2 and hypot
        sums = beats[BEAT_SUMS]
        failures += check_polar("MET", slot, field(sums, 123, 25, True), field(sums, 98, 25, True),
                                field(sums, 148, 16), field(sums, 164, 12), field(sums, 176, 1),
                                worst["MET"])

        # HT from the jets, and the MHT
        ht_jets, ht_failures, unchecked = check_event_sums(slot, beats, jets, settings[3:5],
                                                           lost, worst["MHT"])
        counts["mht unchecked"] += unchecked
        if not lost:
            counts["ht jets"] += ht_jets
        failures += ht_failures

        # Track sums and track MET, with the window test of claimed muons only given PV_DZ
        pv_dz = settings[5] if len(settings) > 5 else None
        if pv_dz is None:
            counts["no pv_dz"] += 1
        vertex, skipped, track_failures = check_tracks(slot, beats, pv_dz, worst["track MET"])
        counts["vertex"] += vertex
        counts["window skipped"] += skipped
        failures += track_failures
    return candidates, counts, kinds, modes, failures, worst


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dump")
    args = parser.parse_args()
    try:
        records, topn, resets, tables = read_records(args.dump)
    except (OSError, ValueError, StopIteration) as error:
        print(f"check_records: cannot read {args.dump}: {error}")
        return 1
    if not records:
        print(f"check_records: no records in {args.dump}")
        return 1
    print(f"check_records: checking {len(records)} records and {len(topn)} top-N records of "
          f"{args.dump}")
    candidates, counts, kinds, modes, failures, worst = check(records, tables)

    # Every active slot sends a top-N record, so a dump without one cannot be checked
    topn_counts, topn_failures = check_topn(records, topn, resets)
    if not topn:
        topn_failures.append("no top-N records in the dump")
    if topn and counts["whole"] and not topn_counts["paired"]:
        topn_failures.append(f"no top-N record pairs with any of the {counts['whole']} whole "
                             f"main records")
    failures += topn_failures
    for failure in failures[:20]:
        print(f"check_records: {failure}")
    status = "FAIL" if failures else "PASS"
    if counts["reset settings"]:
        print(f"check_records: {counts['reset settings']} records have no jet settings in the "
              f"dump, checked with the reset values JET_SEED_PT {JET_SETTINGS_RESET[0]} and "
              f"JET_CONE_DR2 {JET_SETTINGS_RESET[1]}")
    if counts["reset ht settings"]:
        print(f"check_records: {counts['reset ht settings']} records have no HT settings in the "
              f"dump, checked with the reset values HT_JET_PT {HT_SETTINGS_RESET[0]} and "
              f"HT_JET_ETA {HT_SETTINGS_RESET[1]}")
    if counts["reset iso settings"]:
        print(f"check_records: {counts['reset iso settings']} records have no isolation settings "
              f"in the dump, checked with the reset values " +
              " ".join(str(value) for value in ISO_SETTINGS_RESET))
    if counts["reset tau settings"]:
        print(f"check_records: {counts['reset tau settings']} records have no tau settings in "
              f"the dump, checked with the reset values " +
              " ".join(str(value) for value in TAU_SETTINGS_RESET))
    if counts["no calibration"]:
        print(f"check_records: {counts['no calibration']} records have no calibration settings "
              f"in the dump, checked with JET_CAL_ENABLE clear")
    if counts["mht unchecked"]:
        print(f"check_records: {counts['mht unchecked']} records have a saturated merged HT px "
              f"or py field, so only their MHT overflow was checked")
    if counts["no pv_dz"]:
        print(f"check_records: {counts['no pv_dz']} records have no PV_DZ in the dump, so the "
              f"vertex window of their {counts['window skipped']} claimed muons was not checked")
    print(f"check_records: {status} {len(records)} records ({counts['empty']} empty, "
          f"{counts['sums lost']} with sums lost, {counts['jets lost']} with jets lost), "
          f"{candidates} candidates, {counts['vertex']} vertex candidates, {counts['jets']} "
          f"jets, {counts['ht jets']} HT jets, {len(failures)} failures")
    print(f"check_records: {counts['calibrated']} jets calibrated, {counts['factors']} of them "
          f"with a factor other than 1024 and {counts['zero pt']} to pT 0, with "
          f"{len(tables)} calibration table{'' if len(tables) == 1 else 's'} in the dump")
    print(f"check_records: {counts['iso entries']} isolation entries checked ({kinds['electron']} "
          f"electron, {kinds['photon']} photon, {kinds['tau']} tau, {counts['iso ovf']} with ovf), "
          f"em on {counts['charged em']} charged and {counts['neutral em']} neutral candidates")
    print(f"check_records: {counts['taus']} taus checked (" +
          ", ".join(f"{count} {name}" for name, count in modes.items()) +
          f"), {counts['isolated taus']} isolated, {counts['tau iso edges']} at the isolation "
          f"bound, {counts['shared members']} members shared by both taus, "
          f"{counts['near non-members']} non-members in the signal cones")
    print(f"check_records: {topn_counts['records']} top-N records ({topn_counts['empty']} "
          f"empty, {topn_counts['unlocked']} unlocked, {topn_counts['cut']} cut), "
          f"{topn_counts['entries']} entries checked, {topn_counts['paired']} records and "
          f"{topn_counts['compared']} entries compared with their main records, "
          f"{len(topn_failures)} failures")
    print(f"check_records: {topn_counts['main empty']} top-N records kept with an empty main "
          f"record, {topn_counts['unpaired']} without a main record in the dump and "
          f"{topn_counts['mains unpaired']} main records without a top-N record, "
          f"{topn_counts['explained by drops']} of them explained by the "
          f"{topn_counts['main drops']} main and {topn_counts['top-N drops']} top-N records the "
          f"headers count dropped, {topn_counts['explained by reset']} by a reset")
    print(f"check_records: worst px, py error {worst['px, py']:.3f} LSB")
    for name in ("MET", "MHT", "track MET"):
        print(f"check_records: worst {name} angle error {worst[name]['angle']:.3f} LSB, "
              f"magnitude error {worst[name]['magnitude']:.3f} of its bound")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
