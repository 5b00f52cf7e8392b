#!/usr/bin/env python3
"""Events and expected jets for the seeded-cone jet unit."""

import sys
from collections import namedtuple
from pathlib import Path

import numpy as np

SEED = 11
SLOTS = 96
BEATS = 48
MUON_BEAT = 40
NUM_JETS = 8
PT_MAX = (1 << 14) - 1
JET_PT_MAX = (1 << 16) - 1
CLAMP = 511
CONE_MAX = CLAMP * CLAMP
HT_PT_MAX = (1 << 21) - 1
HT_ETA_MAX = 2047
HT_PT_DEFAULT = 120
PX_MIN, PX_MAX = -(1 << 15), (1 << 15) - 1
SLOT_CYCLES = 64
JETS_DELAY = 112
CHARGED, NEUTRAL, MUON = 1, 2, 3
NUM_ISO = 8
ISO_SUM_MAX = (1 << 16) - 1
ELECTRON, PHOTON, TAU = 1, 2, 3
ISO_NAMES = {ELECTRON: "electron", PHOTON: "photon", TAU: "tau"}
ISO_QUOTA = {ELECTRON: 3, PHOTON: 3, TAU: 2}
ISO_FIRST = {ELECTRON: 0, PHOTON: 3, TAU: 6}
ISO_DEFAULTS = (40, 40, 60, 36864, 64, 65536, 4096)
NUM_TAUS = 2
TAU_PRONGS_MAX = 7
TAU_ISO_ONE = 128
TAU_ISO_REL_MAX = 255
CAL_ONE = 1024
FACTOR_MAX = (1 << 12) - 1
CAL_WORDS = 256
CAL_ETA_BINS = 16
CAL_PT_BINS = 32
CAL_SHIFT_MAX = 15
CAL_SHIFT_DEFAULT = 5

CONFIGS = {
    "full": {"trk_cap": 48, "clu_cap": 40, "mu_cap": 8},
    "reduced": {"trk_cap": 8, "clu_cap": 8, "mu_cap": 2},
}

RANDOM_FULL = 140
RANDOM_GAPS = 60
FILL_EVENTS = 14
FILL_READS = 64
CLEAR_OFFSETS = range(JETS_DELAY + 1)

# Offsets from the weight token of the first and last isolation request in the distance stage
REQUEST_CUTS = (52, 60)

# Offsets from the weight token of the first and last tau request load, and of the taus' output load
TAU_CUTS = (60, 64, 111)


def slot_filled(cfg, slot):
    beat = slot // 2
    if slot % 2 == 0:
        return beat < cfg["trk_cap"]
    if beat < MUON_BEAT:
        return beat < cfg["clu_cap"]
    return beat - MUON_BEAT < cfg["mu_cap"]


FILLED = {name: np.array([slot_filled(cfg, s) for s in range(SLOTS)]) for name, cfg in CONFIGS.items()}
REDUCED_SLOTS = [int(s) for s in np.flatnonzero(FILLED["reduced"])]
ALL_SLOTS = list(range(SLOTS))


def slot_kind(slot):
    if slot % 2 == 0:
        return CHARGED
    return NEUTRAL if slot // 2 < MUON_BEAT else MUON


class Coverage:
    def __init__(self):
        self.counts = {}

    def hit(self, name, cond=True):
        if cond:
            self.counts[name] = self.counts.get(name, 0) + 1

    def require(self, names, label):
        for name in names:
            print(f"gen {label}: {name:36s} {self.counts.get(name, 0)}")
        missing = [n for n in names if self.counts.get(n, 0) == 0]
        if missing:
            sys.exit(f"gen {label}: cases not reached: {', '.join(missing)}")


# Reference

Jet = namedtuple("Jet", "pt eta phi members sat ovf factor cal_pt cal_px cal_py")
NO_JET = Jet(*(0,) * len(Jet._fields))


def cal_cell(pt, eta, shift):
    """Table word and half of the bin of a jet's pT and seed eta."""
    eta_bin = min(abs(eta) >> 7, CAL_ETA_BINS - 1)
    pt_bin = min(pt >> shift, CAL_PT_BINS - 1)
    return CAL_PT_BINS // 2 * eta_bin + pt_bin // 2, pt_bin % 2


def factor_of(word, odd):
    return (word >> 12) & FACTOR_MAX if odd else word & FACTOR_MAX


def with_factor(word, odd, factor):
    word = word or 0
    return (word & FACTOR_MAX) | (factor << 12) if odd else (word & (FACTOR_MAX << 12)) | factor


def calibrate(pt, px, py, eta, cal, table):
    """Factor and calibrated pT, px and py of one jet."""
    enable, shift = cal
    factor = CAL_ONE
    if enable:
        addr, odd = cal_cell(pt, eta, shift)
        if table[addr] is None:
            sys.exit(f"gen: a calibrated jet reads the unwritten table word {addr}")
        factor = factor_of(table[addr], odd)
    return factor, (pt * factor + 512) >> 10, (px * factor + 512) >> 10, (py * factor + 512) >> 10


def distances(eta, phi):
    """dR2 between every seed (row) and candidate (column), deltas clamped to 511."""
    deta = eta[None, :] - eta[:, None]
    dphi = (phi[None, :] - phi[:, None]) % 4096
    dphi = np.where(dphi >= 2048, dphi - 4096, dphi)
    a = np.minimum(np.abs(deta), CLAMP)
    b = np.minimum(np.abs(dphi), CLAMP)
    return a * a + b * b, np.abs(phi[None, :] - phi[:, None]) > 2048


def cluster(ev, filled, cov, table):
    """Jets of one event in record order, calibrated with the table of the event's bank."""
    if not ev["locked"]:
        cov.hit("unlocked event")
        return [NO_JET] * NUM_JETS
    pt = np.where(filled, ev["pt"], 0)
    seed_pt, cone = ev["seed"], ev["cone"]
    dr2, seam = distances(ev["eta"], ev["phi"])
    claimed = np.zeros(SLOTS, dtype=bool)
    jets = []
    raw = []
    while len(jets) < NUM_JETS:
        open_seeds = ~claimed & (pt >= seed_pt)
        if not open_seeds.any():
            break
        s = int(np.argmax(np.where(open_seeds, pt, -1)))
        cov.hit("seed tie to the lower slot", np.count_nonzero(open_seeds & (pt == pt[s])) > 1)
        cov.hit("seed at exactly JET_SEED_PT", pt[s] == seed_pt)
        free = ~claimed & (pt > 0)
        free[s] = False
        members = free & (dr2[s] < cone)
        cov.hit("member at dR2 = cone - 1", np.any(free & (dr2[s] == cone - 1)))
        cov.hit("outsider at dR2 = cone", np.any(free & (dr2[s] == cone)))
        cov.hit("member across the phi seam", np.any(members & seam[s]))
        cov.hit("clamped delta outside", np.any(free & (dr2[s] >= CONE_MAX) & (dr2[s] >= cone)))
        cov.hit("pt 0 inside the cone", np.any(~claimed & (pt == 0) & filled & (dr2[s] < cone)))
        cov.hit("claimed slot inside a later cone",
                len(jets) > 0 and np.any(claimed & (pt > 0) & (dr2[s] < cone)))
        cov.hit("member below JET_SEED_PT", np.any(members & (pt < seed_pt)))
        members[s] = True
        claimed |= members
        exact_pt = int(pt[members].sum())
        exact_px = int(ev["px"][members].sum())
        exact_py = int(ev["py"][members].sum())
        eta = int(ev["eta"][s])
        factor, cal_pt, cal_px, cal_py = calibrate(exact_pt, exact_px, exact_py, eta, ev["cal"], table)
        sat = int(np.any(ev["sat"][members]))
        ovf = int(cal_pt > JET_PT_MAX)
        cov.hit("pt_ovf", ovf)
        cov.hit("pT 65535 without pt_ovf", cal_pt == JET_PT_MAX)
        cov.hit("sat member", sat)
        cov.hit("96 members", np.count_nonzero(members) == SLOTS)
        calibration_cases(cov, ev["cal"], exact_pt, exact_px, eta, factor, cal_pt)
        jets.append(Jet(min(cal_pt, JET_PT_MAX), eta, int(ev["phi"][s]), int(np.count_nonzero(members)), sat,
                        ovf, factor, cal_pt, cal_px, cal_py))
        raw.append(exact_pt)
    left = np.count_nonzero(~claimed & (pt >= seed_pt))
    cov.hit("seeds left after eight jets", len(jets) == NUM_JETS and left > 0)
    cov.hit("eight jets", len(jets) == NUM_JETS)
    cov.hit("no jet", len(jets) == 0)
    order = sorted(range(len(jets)), key=lambda j: -jets[j].cal_pt)
    exact = [jets[j].cal_pt for j in order]
    cov.hit("sort tie", len(set(exact)) < len(exact))
    cov.hit("sort reorders", order != sorted(order))
    cov.hit("calibration reorders the jets", order != sorted(range(len(jets)), key=lambda j: -raw[j]))
    cov.hit("two jets tied at calibrated pT 0", exact.count(0) >= 2)
    cov.hit("calibration on" if ev["cal"][0] else "calibration off", jets)
    cov.hit("JET_SEED_PT 1", seed_pt == 1)
    cov.hit("JET_SEED_PT 16383", seed_pt == PT_MAX)
    cov.hit("JET_CONE_DR2 1", cone == 1)
    cov.hit("JET_CONE_DR2 261121", cone == CONE_MAX)
    cov.hit(f"bank {ev['bank']}")
    return [jets[j] for j in order] + [NO_JET] * (NUM_JETS - len(jets))


def calibration_cases(cov, cal, pt, px, eta, factor, cal_pt):
    """Edges of the lookup and the rounding that one calibrated jet reaches."""
    enable, shift = cal
    if not enable:
        cov.hit("factor 1024 with calibration off", factor == CAL_ONE)
        return
    for value in (0, 1, FACTOR_MAX):
        cov.hit(f"factor {value}", factor == value)
    cov.hit("factor 1024 from the table", factor == CAL_ONE)
    for value in (-2048, 2047, 127, 128, -127, -128):
        cov.hit(f"eta {value}", eta == value)
    cov.hit("eta bins 14 and 15 at |eta| 1919 and 1920", abs(eta) in (1919, 1920))
    pt_bin = pt >> shift
    edge = 1 << shift
    cov.hit("pT at a bin edge", 0 < pt_bin < CAL_PT_BINS and pt % edge == 0)
    cov.hit("pT one below a bin edge", shift > 0 and 0 < (pt + 1) >> shift < CAL_PT_BINS and (pt + 1) % edge == 0)
    cov.hit("pT in bin 31", pt_bin == CAL_PT_BINS - 1)
    cov.hit("pT past bin 31", pt_bin >= CAL_PT_BINS)
    cov.hit("odd pT bin", min(pt_bin, CAL_PT_BINS - 1) % 2 == 1)
    cov.hit("even pT bin", min(pt_bin, CAL_PT_BINS - 1) % 2 == 0)
    cov.hit("JET_CAL_SHIFT 0", shift == 0)
    cov.hit(f"JET_CAL_SHIFT {CAL_SHIFT_MAX}", shift == CAL_SHIFT_MAX)
    cov.hit("calibrated pT 0 from a nonzero pT", pt > 0 and cal_pt == 0)
    cov.hit("pt_ovf only after calibration", pt <= JET_PT_MAX < cal_pt)
    cov.hit("pt_ovf cleared by calibration", cal_pt <= JET_PT_MAX < pt)
    cov.hit("negative px rounds half up", px < 0 and px * factor % 1024 == 512)
    cov.hit("positive px rounds half up", px > 0 and px * factor % 1024 == 512)


def ht_sums(jets, ht_pt, ht_eta, cov):
    """HT, px and py sums of the formed jets inside both HT bounds."""
    formed = [jet for jet in jets if jet.members > 0]
    taken = [jet for jet in formed if jet.cal_pt >= ht_pt and abs(jet.eta) <= ht_eta]
    for jet in formed:
        eta_in = abs(jet.eta) <= ht_eta
        pt_in = jet.cal_pt >= ht_pt
        cov.hit("HT jet at exactly HT_JET_PT", jet.cal_pt == ht_pt and eta_in)
        cov.hit("jet at HT_JET_PT - 1 left out", jet.cal_pt == ht_pt - 1 and eta_in)
        cov.hit("HT jet at |eta| = HT_JET_ETA", abs(jet.eta) == ht_eta and pt_in)
        cov.hit("|eta| = HT_JET_ETA + 1 left out", abs(jet.eta) == ht_eta + 1 and pt_in)
        cov.hit("HT jet at eta = -HT_JET_ETA", jet.eta == -ht_eta and pt_in)
        cov.hit("jet at eta -2048 left out", jet.eta == -2048 and pt_in)
        cov.hit("HT jet at eta 2047", jet.eta == 2047 and pt_in and eta_in)
        cov.hit("HT jet at exactly HT_JET_PT after calibration",
                jet.cal_pt == ht_pt and eta_in and jet.factor != CAL_ONE)
    cov.hit("HT takes every jet", formed and len(taken) == len(formed))
    cov.hit("HT takes no jet", formed and not taken)
    cov.hit("HT takes some jets", 0 < len(taken) < len(formed))
    cov.hit("HT of eight jets", len(taken) == NUM_JETS)
    cov.hit("HT_JET_PT 0", ht_pt == 0)
    cov.hit("HT_JET_PT 2097151", ht_pt == HT_PT_MAX)
    cov.hit("HT_JET_ETA 0", ht_eta == 0)
    cov.hit("HT_JET_ETA 2047", ht_eta == HT_ETA_MAX)
    sums = (sum(jet.cal_pt for jet in taken), sum(jet.cal_px for jet in taken), sum(jet.cal_py for jet in taken))
    cov.hit("HT px and py negative", sums[1] < 0 and sums[2] < 0)
    cov.hit("HT px beyond 22 bits", abs(sums[1]) >= 1 << 21)
    cov.hit("HT beyond 22 bits", sums[0] >= 1 << 22)
    return sums


def iso_settings(ev, kind):
    """Threshold, cone and inner bound of one seed kind."""
    e_pt, g_pt, tau_pt, eg_cone, eg_inner, tau_cone, tau_inner = ev["iso"]
    if kind == TAU:
        return tau_pt, tau_cone, tau_inner
    return (e_pt if kind == ELECTRON else g_pt), eg_cone, eg_inner


def iso_kind(ev, slot):
    """Seed kind of a candidate slot before its threshold, or 0."""
    if slot % 2 == 0:
        if ev["ctype"][slot] == CHARGED and ev["vertex"][slot]:
            return ELECTRON if ev["em"][slot] else TAU
        return 0
    return PHOTON if ev["ctype"][slot] == NEUTRAL and ev["em"][slot] else 0


def isolation(ev, filled, cov):
    """Isolation entries (kind, slot, ovf, sum) of one event, and the exact sums behind them."""
    entries = [(0, 0, 0, 0)] * NUM_ISO
    exact = [0] * NUM_ISO
    if not ev["locked"]:
        return entries, exact
    pt = np.where(filled, ev["pt"], 0)
    dr2, seam = distances(ev["eta"], ev["phi"])
    seeds = {kind: [] for kind in ISO_NAMES}
    for slot in np.flatnonzero(filled):
        kind = iso_kind(ev, slot)
        if kind:
            threshold = iso_settings(ev, kind)[0]
            cov.hit(f"{ISO_NAMES[kind]} at exactly its threshold", ev["pt"][slot] == threshold)
            cov.hit(f"{ISO_NAMES[kind]} below its threshold", ev["pt"][slot] < threshold)
            if ev["pt"][slot] >= threshold:
                seeds[kind].append(int(slot))
        elif slot % 2 == 0:
            cov.hit("em track without vertex", ev["ctype"][slot] == CHARGED and ev["em"][slot])
        else:
            cov.hit("em candidate that is no neutral", ev["ctype"][slot] == MUON and ev["em"][slot])
    cov.hit("no isolation seed", not any(seeds.values()))
    for kind, name in ISO_NAMES.items():
        cov.hit(f"{name} seed", seeds[kind])
        cov.hit(f"{name}s past the quota", len(seeds[kind]) > ISO_QUOTA[kind])
        _, cone, inner = iso_settings(ev, kind)
        for n, s in enumerate(seeds[kind][:ISO_QUOTA[kind]]):
            others = pt > 0
            others[s] = False
            ring = others & (dr2[s] >= inner) & (dr2[s] < cone)
            cov.hit("ring member at dR2 = inner", inner < cone and np.any(others & (dr2[s] == inner)))
            cov.hit("outsider at dR2 = inner - 1", inner < cone and np.any(others & (dr2[s] == inner - 1)))
            cov.hit("ring member at dR2 = cone - 1", np.any(ring & (dr2[s] == cone - 1)))
            cov.hit("outsider at dR2 = cone", inner < cone and np.any(others & (dr2[s] == cone)))
            cov.hit("inner 0 with a member on the seed", inner == 0 and np.any(ring & (dr2[s] == 0)))
            cov.hit("inner at or past the cone", inner >= cone and np.any(others & (dr2[s] < cone)))
            cov.hit("ring member across the phi seam", np.any(ring & seam[s]))
            cov.hit("saturated ring member", np.any(ring & (pt == PT_MAX)))
            cov.hit("pt 0 inside the ring", np.any(filled & (pt == 0) & (dr2[s] >= inner) & (dr2[s] < cone)))
            total = int(pt[ring].sum())
            cov.hit("isolation sum past 65535", total > ISO_SUM_MAX)
            cov.hit("isolation sum of exactly 65535", total == ISO_SUM_MAX)
            entries[ISO_FIRST[kind] + n] = (kind, s, int(total > ISO_SUM_MAX), min(total, ISO_SUM_MAX))
            exact[ISO_FIRST[kind] + n] = total
    return entries, exact


def tau_mode(prongs, photon_pt, pi0_pt):
    if prongs == 1:
        return int(photon_pt >= pi0_pt)
    return 2 if prongs == 3 else 3


def hadronic_taus(ev, filled, entries, exact, cov):
    """Both taus of one event, each as (pt, pt_ovf, prongs, mode, isolated, sat, photon_pt, photon_ovf,
    slot, eta, phi, iso)."""
    zero = (0,) * 12
    if not ev["locked"]:
        return [zero] * NUM_TAUS
    signal, pi0_pt, iso_rel = ev["tau"]
    pt = np.where(filled, ev["pt"], 0)
    dr2, seam = distances(ev["eta"], ev["phi"])
    prong = filled & (ev["ctype"] == CHARGED) & (ev["vertex"] == 1)
    photon = filled & (ev["ctype"] == NEUTRAL) & (ev["em"] == 1)
    taus = []
    seen_members = []
    for t in range(NUM_TAUS):
        entry = ISO_FIRST[TAU] + t
        kind, s, _, iso_sum = entries[entry]
        if kind != TAU:
            taus.append(zero)
            continue
        cone = dr2[s] < signal
        within = cone & (pt > 0)
        prongs = within & prong
        photons = within & photon
        members = prongs | photons
        seen_members.append(members)
        tau_pt = int(pt[members].sum())
        photon_pt = int(pt[photons].sum())
        count = int(np.count_nonzero(prongs))
        mode = tau_mode(count, photon_pt, pi0_pt)
        iso = exact[entry]
        isolated = int(TAU_ISO_ONE * iso <= iso_rel * tau_pt)
        sat = int(np.any(ev["sat"][members]))
        taus.append((min(tau_pt, JET_PT_MAX), int(tau_pt > JET_PT_MAX), min(count, TAU_PRONGS_MAX), mode,
                     isolated, sat, min(photon_pt, JET_PT_MAX), int(photon_pt > JET_PT_MAX), s,
                     int(ev["eta"][s]), int(ev["phi"][s]), iso_sum))

        # Member kinds and cone edges
        in_cone = filled & cone
        cov.hit("prong member besides the seed", np.count_nonzero(prongs) > 1)
        cov.hit("photon member", np.any(photons))
        cov.hit("neutral hadron inside the signal cone",
                np.any(within & (ev["ctype"] == NEUTRAL) & (ev["em"] == 0)))
        cov.hit("charged without vertex inside the signal cone",
                np.any(within & (ev["ctype"] == CHARGED) & (ev["vertex"] == 0)))
        cov.hit("muon slot with em and vertex inside the signal cone",
                np.any(within & (ev["ctype"] == MUON) & (ev["em"] == 1) & (ev["vertex"] == 1)))
        cov.hit("pt 0 prong inside the signal cone", np.any(in_cone & prong & (pt == 0)))
        cov.hit("pt 0 photon inside the signal cone", np.any(in_cone & photon & (pt == 0)))
        cov.hit("tau member at dR2 = signal - 1", np.any(members & (dr2[s] == signal - 1)))
        kinds = (prong | photon) & (pt > 0)
        cov.hit("prong or photon at dR2 = signal left out", np.any(kinds & (dr2[s] == signal)))
        cov.hit("tau member across the phi seam", np.any(members & seam[s]))
        cov.hit("clamped prong or photon outside a signal of 261121",
                signal == CONE_MAX and np.any(kinds & (dr2[s] >= CONE_MAX)))

        # Prong counts and modes
        for n in (1, 2, 3, 4, TAU_PRONGS_MAX):
            cov.hit(f"{n} prongs", count == n)
        cov.hit("more than 7 prongs", count > TAU_PRONGS_MAX)
        cov.hit("one prong, photon pT = TAU_PI0_PT", count == 1 and photon_pt == pi0_pt)
        cov.hit("one prong, photon pT = TAU_PI0_PT - 1", count == 1 and photon_pt == pi0_pt - 1)
        cov.hit("one prong, no photon", count == 1 and photon_pt == 0)
        cov.hit("three prongs with photons", count == 3 and photon_pt > 0)

        # Relative isolation
        margin = TAU_ISO_ONE * iso - iso_rel * tau_pt
        cov.hit("isolated at equality", margin == 0)
        cov.hit("not isolated, just past equality", 0 < margin <= TAU_ISO_ONE)
        cov.hit("isolated tau", isolated)
        cov.hit("tau not isolated", not isolated)
        cov.hit("exact iso decides against the saturated one",
                iso > ISO_SUM_MAX and (TAU_ISO_ONE * ISO_SUM_MAX <= iso_rel * tau_pt) != bool(isolated))
        for rel in (0, TAU_ISO_ONE, TAU_ISO_REL_MAX):
            cov.hit(f"TAU_ISO_REL {rel}", iso_rel == rel)

        # Sums and flags
        cov.hit("sat tau member", sat)
        cov.hit("tau pT past 65535", tau_pt > JET_PT_MAX)
        cov.hit("tau pT of exactly 65535", tau_pt == JET_PT_MAX)
        cov.hit("photon pT past 65535", photon_pt > JET_PT_MAX)
        cov.hit("photon pT of exactly 65535", photon_pt == JET_PT_MAX)
        cov.hit("TAU_SIGNAL_DR2 1", signal == 1)
        cov.hit("TAU_SIGNAL_DR2 261121", signal == CONE_MAX)
        cov.hit("TAU_PI0_PT 1", pi0_pt == 1)
        cov.hit("TAU_PI0_PT 16383", pi0_pt == PT_MAX)
    found = len(seen_members)
    cov.hit("no tau", found == 0)
    cov.hit("one tau", found == 1)
    cov.hit("two taus", found == 2)
    cov.hit("taus sharing a member", found == 2 and np.any(seen_members[0] & seen_members[1]))
    return taus


# Events

def blank():
    ev = {key: np.zeros(SLOTS, dtype=np.int64)
          for key in ("pt", "eta", "phi", "sat", "em", "vertex", "px", "py", "ctype")}
    ev["locked"] = 1
    ev["kind"] = "directed"
    return ev


def put(ev, rng, slot, pt, eta, phi, sat=0, em=0, vertex=0):
    ev["pt"][slot] = pt
    ev["eta"][slot] = eta
    ev["phi"][slot] = phi % 4096
    ev["sat"][slot] = sat
    ev["em"][slot] = em
    ev["vertex"][slot] = vertex
    ev["ctype"][slot] = slot_kind(slot)
    ev["px"][slot] = rng.integers(-32768, 32768)
    ev["py"][slot] = rng.integers(-32768, 32768)


def two_squares(value):
    pairs = []
    for a in range(min(CLAMP, int(np.sqrt(value))) + 1):
        b = int(round(np.sqrt(value - a * a)))
        if b <= CLAMP and a * a + b * b == value:
            pairs.append((a, b))
    return pairs


def edge_cone(rng, low, high):
    """A cone for which both cone - 1 and cone are sums of two squares."""
    while True:
        cone = int(rng.integers(low, high + 1))
        if two_squares(cone - 1) and two_squares(cone):
            return cone


def random_settings(rng):
    seed = int(rng.choice([rng.integers(1, 40), rng.integers(20, 400), rng.integers(100, 3000),
                           rng.integers(1, PT_MAX + 1)]))
    cone = int(rng.choice([rng.integers(1, 200), rng.integers(200, 20000), rng.integers(5000, 100000),
                           rng.integers(1, CONE_MAX + 1)]))
    if rng.random() < 0.3:
        cone = edge_cone(rng, 50, 150000)
    return seed, cone


def fill_random(ev, rng, slots, settings):
    """Candidates around a few centres, with ties, empty slots and cone edges."""
    seed, cone = settings
    ev["kind"] = "random"
    radius = max(1.0, np.sqrt(cone))
    centres = [(int(rng.integers(-2048, 2048)), int(rng.integers(0, 4096)))
               for _ in range(int(rng.integers(0, 10)))]
    if centres and rng.random() < 0.3:
        centres[0] = (centres[0][0], int(rng.choice([0, 4095, 4090, 5])))
    fill = rng.choice([0.2, 0.6, 1.0])
    tie_heavy = rng.random() < 0.25
    levels = np.array([0, seed // 2, seed, seed, 2 * seed, 3 * seed]).clip(0, PT_MAX)
    for slot in slots:
        if rng.random() > fill:
            if rng.random() < 0.3:
                put(ev, rng, slot, 0, rng.integers(-2048, 2048), rng.integers(0, 4096))
            continue
        if tie_heavy:
            pt = int(rng.choice(levels))
        else:
            pt = int(rng.choice([0, rng.integers(1, 50), rng.integers(1, 2 * seed + 2),
                                 rng.integers(1, 3000), rng.integers(1, PT_MAX + 1), PT_MAX, seed]))
        pt = min(max(pt, 0), PT_MAX)
        if centres and rng.random() < 0.8:
            eta0, phi0 = centres[int(rng.integers(len(centres)))]
            spread = radius * rng.uniform(0.2, 1.3)
            eta = int(np.clip(eta0 + rng.normal(0, spread), -2048, 2047))
            phi = int(phi0 + rng.normal(0, spread))
        else:
            eta, phi = int(rng.integers(-2048, 2048)), int(rng.integers(0, 4096))
        sat = int(pt == PT_MAX or rng.random() < 0.05)
        put(ev, rng, slot, pt, eta, phi, sat, em=int(rng.random() < 0.4), vertex=int(rng.random() < 0.7))
    # A pair at each side of the cone edge from the hardest candidate
    hard = max(slots, key=lambda s: ev["pt"][s])
    if ev["pt"][hard] and rng.random() < 0.5:
        free = [s for s in slots if s != hard]
        for value, slot in zip((cone - 1, cone), rng.choice(free, 2, replace=False)):
            pairs = two_squares(value)
            if pairs:
                a, b = pairs[int(rng.integers(len(pairs)))]
                a, b = (a, b) if rng.random() < 0.5 else (b, a)
                eta = ev["eta"][hard] + a * rng.choice([-1, 1])
                if -2048 <= eta <= 2047:
                    put(ev, rng, int(slot), int(rng.integers(1, PT_MAX + 1)), eta,
                        ev["phi"][hard] + b * rng.choice([-1, 1]))
    return ev


def spaced(rng, slots, count):
    return [slots[i] for i in sorted(rng.choice(len(slots), count, replace=False))]


def ev_ties(rng, slots):
    """Seed ties, a candidate in two cones, and exact pT ties sorted by formation."""
    ev = blank()
    s = spaced(rng, slots, 12)
    put(ev, rng, s[2], 300, 0, 100)
    put(ev, rng, s[1], 300, 0, 140)
    put(ev, rng, s[0], 40, 0, 120)
    put(ev, rng, s[4], 200, 800, 1000)
    put(ev, rng, s[5], 100, 810, 1000)
    put(ev, rng, s[3], 250, -800, 2000)
    put(ev, rng, s[6], 50, -800, 2010)
    put(ev, rng, s[7], 150, 1500, 3000)
    put(ev, rng, s[8], 150, -1500, 3000)
    put(ev, rng, s[9], 0, 0, 125, sat=1)
    put(ev, rng, s[10], 49, 1500, 3015)
    put(ev, rng, s[11], 49, 1500, 3100)
    return ev, (50, 1000)


def ev_adjacent_tie(rng, slots):
    """Equal seeds in the two halves of one beat and across two beats."""
    ev = blank()
    pairs = [(a, b) for a, b in zip(slots, slots[1:]) if b == a + 1]
    first = pairs[int(rng.integers(len(pairs)))]
    put(ev, rng, first[1], 700, -200, 50)
    put(ev, rng, first[0], 700, 200, 50)
    rest = [s for s in slots if s not in first]
    put(ev, rng, rest[0], 700, 1000, 2050)
    put(ev, rng, rest[-1], 700, 1000, 2070)
    return ev, (100, 900)


def ev_seam(rng, slots):
    ev = blank()
    s = spaced(rng, slots, 10)
    put(ev, rng, s[5], 900, 10, 4090)
    put(ev, rng, s[0], 30, 12, 5)
    put(ev, rng, s[1], 31, 8, 0)
    put(ev, rng, s[2], 32, 10, 4095)
    put(ev, rng, s[3], 800, -500, 3)
    put(ev, rng, s[4], 33, -505, 4085)
    put(ev, rng, s[6], 34, -500, 4095 - 40)
    put(ev, rng, s[7], 600, 1200, 2048)
    put(ev, rng, s[8], 35, 1200, 2048 + 2048)
    put(ev, rng, s[9], 36, 1200, 2048 - 2047)
    return ev, (20, 2000)


def ev_cone_edge(rng, slots, cone):
    """Members at dR2 = cone - 1 and outsiders at dR2 = cone, in every quadrant."""
    ev = blank()
    s = list(spaced(rng, slots, min(len(slots), 17)))
    seed_slot = s.pop(int(rng.integers(len(s))))
    eta0, phi0 = int(rng.integers(-1000, 1000)), int(rng.choice([0, 4095, int(rng.integers(0, 4096))]))
    put(ev, rng, seed_slot, 5000, eta0, phi0)
    i = 0
    for value in (cone - 1, cone):
        pairs = two_squares(value)
        for sign_eta, sign_phi, swap in ((1, 1, 0), (-1, 1, 1), (1, -1, 0), (-1, -1, 1)):
            if i >= len(s) or not pairs:
                break
            a, b = pairs[i % len(pairs)]
            if swap:
                a, b = b, a
            put(ev, rng, s[i], int(rng.integers(1, 4000)), eta0 + sign_eta * a, phi0 + sign_phi * b)
            i += 1
    return ev, (4000, cone)


def ev_many_seeds(rng, slots, count=12):
    ev = blank()
    s = spaced(rng, slots, count + 2)
    for i, slot in enumerate(s[:count]):
        put(ev, rng, slot, 1000 + 37 * ((i * 7) % count), -1800 + 300 * i, 300 * i)
    put(ev, rng, s[count], 999, -1800, 20)
    put(ev, rng, s[count + 1], 10, 1500, 3500)
    return ev, (500, 400)


def ev_saturated(rng, slots, together):
    ev = blank()
    for slot in slots:
        if together:
            put(ev, rng, slot, PT_MAX, 100, 4095, sat=1)
        else:
            put(ev, rng, slot, PT_MAX, rng.integers(-2048, 2048), rng.integers(0, 4096), sat=1)
    return ev


def ev_overflow_edge(rng, slots):
    """Jets of exactly 65535 and 65536."""
    ev = blank()
    s = spaced(rng, slots, 10)
    for i in range(4):
        put(ev, rng, s[i], PT_MAX, 0, 1000 + i)
    put(ev, rng, s[4], 3, 0, 1010)
    for i in range(4):
        put(ev, rng, s[5 + i], PT_MAX, 1000, 3000 + i)
    put(ev, rng, s[9], 4, 1000, 3010)
    return ev, (PT_MAX, 400)


def ev_extremes(rng, slots, seed, cone):
    """Candidates at the eta ends, on one spot, and at clamped distances."""
    ev = blank()
    s = spaced(rng, slots, min(len(slots), 14))
    put(ev, rng, s[0], 16000, -2048, 0)
    put(ev, rng, s[1], 7, 2047, 0)
    put(ev, rng, s[2], 8, -2048 + 510, 22)
    put(ev, rng, s[3], 9, -2048 + 511, 0)
    put(ev, rng, s[4], 10, -2048, 2048)
    put(ev, rng, s[5], 11, -2048, 511)
    put(ev, rng, s[6], 12, -2048, 4096 - 510)
    put(ev, rng, s[7], 1, 600, 600)
    put(ev, rng, s[8], 1, 600, 600)
    put(ev, rng, s[9], 1, 601, 600)
    put(ev, rng, s[10], PT_MAX, -100, 3000, sat=1)
    put(ev, rng, s[11], PT_MAX - 1, -100, 3001)
    put(ev, rng, s[12 % len(s)], 2, -100, 3000)
    put(ev, rng, s[13 % len(s)], 0, -100, 3000, sat=1)
    return ev, (seed, cone)


def ev_seed_threshold(rng, slots):
    """pT at JET_SEED_PT seeds, one below only joins, zero never joins."""
    ev = blank()
    s = spaced(rng, slots, 7)
    put(ev, rng, s[3], 120, 0, 0)
    put(ev, rng, s[0], 119, 5, 5)
    put(ev, rng, s[1], 0, 3, 3, sat=1)
    put(ev, rng, s[2], 119, -900, 2000)
    put(ev, rng, s[4], 120, 900, 2000)
    put(ev, rng, s[5], 121, 900, 2100)
    put(ev, rng, s[6], 119, 900, 2030, sat=1)
    return ev, (120, 1000)


def ev_ht_edges(rng, slots, ht_pt, ht_eta):
    """One-candidate jets at each side of both HT bounds, for a cone of 1."""
    ev = blank()
    s = spaced(rng, slots, 8)
    hard = min(ht_pt + 50, PT_MAX)
    jets = [(ht_pt, 0), (ht_pt - 1, 0), (hard, ht_eta), (hard - 1, -ht_eta), (hard - 2, ht_eta + 1),
            (hard - 3, -ht_eta - 1), (hard - 4, -2048), (hard - 5, 2047)]
    for i, (pt, eta) in enumerate(jets):
        if pt >= 1 and -2048 <= eta <= 2047:
            put(ev, rng, s[i], pt, eta, 500 * i)
    ev["ht"] = (ht_pt, ht_eta)
    return ev, (1, 1)


def ev_full_scale(rng, together):
    """Every slot at full pT with the most negative px and the most positive py."""
    ev = ev_saturated(rng, ALL_SLOTS, together)
    ev["px"][:] = PX_MIN
    ev["py"][:] = PX_MAX
    ev["ht"] = (0, HT_ETA_MAX)
    return ev


def random_iso(rng):
    """Isolation thresholds and bounds: e, photon and tau pT, then e/photon and tau cone and inner."""
    def threshold():
        return int(rng.choice([1, 40, 60, rng.integers(1, 300), rng.integers(100, 3000), rng.integers(0, PT_MAX + 1),
                               PT_MAX, 0 if rng.random() < 0.1 else 20]))

    def bounds():
        cone = int(rng.choice([rng.integers(1, 200), rng.integers(200, 20000), rng.integers(5000, 100000),
                               rng.integers(1, CONE_MAX + 1), 36864, 65536, CONE_MAX, (1 << 18) - 1]))
        if rng.random() < 0.2:
            cone = edge_cone(rng, 50, 150000)
        inner = int(rng.choice([0, 0, 64, 4096, rng.integers(0, cone + 1), rng.integers(0, cone // 4 + 1),
                                rng.integers(cone, (1 << 18))]))
        return cone, inner

    # Keep ISO_TAU_PT in its register range, because a tau seed of pT 0 would be a tau without a prong
    e_pt, g_pt, tau_pt = threshold(), threshold(), max(1, threshold())
    return (e_pt, g_pt, tau_pt, *bounds(), *bounds())


def lower_slots(slots):
    return [s for s in slots if s % 2 == 0]


def upper_slots(slots):
    return [s for s in slots if s % 2 == 1 and s // 2 < MUON_BEAT]


def put_seed(ev, rng, slot, kind, pt, eta, phi, sat=0):
    put(ev, rng, slot, pt, eta, phi, sat, em=int(kind != TAU), vertex=int(kind != PHOTON))


def near(rng, eta0, phi0, value):
    """A position at dR2 = value from (eta0, phi0), or None."""
    pairs = two_squares(value)
    if not pairs:
        return None
    a, b = pairs[int(rng.integers(len(pairs)))]
    a, b = (a, b) if rng.random() < 0.5 else (b, a)
    sign = 1 if rng.random() < 0.5 else -1
    eta = eta0 + sign * a
    if not -2048 <= eta <= 2047:
        eta = eta0 - sign * a
    return eta, phi0 + int(rng.choice([-1, 1])) * b


def with_iso(ev, rng, kind, threshold, cone, inner):
    """Random isolation settings with those of one kind replaced."""
    iso = list(random_iso(rng))
    iso[{ELECTRON: 0, PHOTON: 1, TAU: 2}[kind]] = threshold
    first = 5 if kind == TAU else 3
    iso[first:first + 2] = [cone, inner]
    ev["iso"] = tuple(iso)
    return ev


def ev_iso_ring(rng, slots, kind, cone, inner):
    """One seed with candidates on both sides of both ring bounds, often across the phi seam."""
    ev = blank()
    pool = upper_slots(slots) if kind == PHOTON else lower_slots(slots)
    seed = pool[int(rng.integers(len(pool)))]
    eta0 = int(rng.integers(-1000, 1000))
    phi0 = int(rng.choice([0, 4095, 3, int(rng.integers(0, 4096))]))
    put_seed(ev, rng, seed, kind, 700, eta0, phi0)
    rest = [int(s) for s in rng.permutation([s for s in slots if s != seed])]
    for value in (inner - 1, inner, inner, cone - 1, cone - 1, cone):
        spot = near(rng, eta0, phi0, value) if value >= 0 and rest else None
        if spot:
            pt = int(rng.choice([rng.integers(1, 4000), PT_MAX]))
            put(ev, rng, rest.pop(), pt, *spot, sat=int(pt == PT_MAX))
    while np.count_nonzero(ev["pt"]) < NUM_JETS + 2 and rest:
        put(ev, rng, rest.pop(), int(rng.integers(1, 3000)), int(rng.integers(-2048, 2048)), int(rng.integers(0, 4096)))
    return with_iso(ev, rng, kind, 700, cone, inner), (1, int(rng.choice([1, 50])))


def ev_iso_quota(rng, slots):
    """More seeds of each kind than its quota, in mixed slot order, beside candidates that are no seeds."""
    ev = blank()
    lower = [int(s) for s in rng.permutation(lower_slots(slots))]
    upper = [int(s) for s in rng.permutation(upper_slots(slots))]
    extra = int(len(lower) > 8)
    for kind in [ELECTRON] * (4 + extra) + [TAU] * (3 + extra) + [0]:
        slot = lower.pop()
        pt = int(rng.integers(100, 3000))
        if kind:
            put_seed(ev, rng, slot, kind, pt, int(rng.integers(-2048, 2048)), int(rng.integers(0, 4096)))
        else:
            put(ev, rng, slot, pt, 0, 100, em=1)
    for kind in [PHOTON] * (4 + extra) + [0] * 2:
        slot = upper.pop()
        put(ev, rng, slot, int(rng.integers(100, 3000)), int(rng.integers(-2048, 2048)), int(rng.integers(0, 4096)),
            em=int(kind == PHOTON), vertex=1)
    ev["iso"] = (100, 100, 100, 65536, 0, 65536, 0)
    return ev, (1, 1)


def ev_iso_overflow(rng, slots):
    """Rings of five saturated candidates (81915) and of exactly 65535."""
    ev = blank()
    lower = lower_slots(slots)
    upper = upper_slots(slots)
    put_seed(ev, rng, lower[0], ELECTRON, 200, -1000, 4090)
    put_seed(ev, rng, upper[0], PHOTON, 200, 1000, 2000)
    rest = [int(s) for s in rng.permutation([s for s in slots if s not in (lower[0], upper[0])])]
    for i in range(1, 6):
        put(ev, rng, rest.pop(), PT_MAX, -1000 + 10 * i, 4090 + 3 * i, sat=1)
        put(ev, rng, rest.pop(), PT_MAX if i < 5 else 3, 1000, 2000 - 10 * i, sat=int(i < 5))
    ev["iso"] = (200, 200, 60, 10000, 0, 65536, 4096)
    return ev, (1, 1)


def ev_iso_none(rng, slots):
    """A locked event full of candidates and no isolation seed."""
    ev = fill_random(blank(), rng, slots, (1, 1000))
    ev["em"][:] = 0
    ev["vertex"][:] = 0
    return ev, (1, 1000)


def random_tau(rng):
    """Signal cone, pi0 threshold and relative isolation bound."""
    signal = int(rng.choice([rng.integers(1, 100), rng.integers(100, 20000), 4096, rng.integers(1, CONE_MAX + 1),
                             CONE_MAX, 1]))
    if rng.random() < 0.2:
        signal = edge_cone(rng, 2, 100000)
    pi0_pt = int(rng.choice([10, 1, rng.integers(1, 300), rng.integers(1, 5000), rng.integers(1, PT_MAX + 1), PT_MAX]))
    iso_rel = int(rng.choice([32, 0, TAU_ISO_ONE, TAU_ISO_REL_MAX, rng.integers(0, 256), rng.integers(0, 256)]))
    return signal, pi0_pt, iso_rel


def muon_slots(slots):
    return [s for s in slots if s % 2 == 1 and s // 2 >= MUON_BEAT]


def inside(rng, eta0, phi0, signal):
    """A position at a random dR2 below signal."""
    limit = signal - 1
    a = int(rng.integers(0, int(np.sqrt(limit)) + 1))
    b = int(rng.integers(0, int(np.sqrt(limit - a * a)) + 1))
    a, b = (a, b) if rng.random() < 0.5 else (b, a)
    return eta0 + int(rng.choice([-1, 1])) * a, phi0 + int(rng.choice([-1, 1])) * b


class TauPools:
    """Free slots by kind, so that each tau takes its members without reuse."""

    def __init__(self, rng, slots):
        self.lower = [int(s) for s in rng.permutation(lower_slots(slots))]
        self.upper = [int(s) for s in rng.permutation(upper_slots(slots))]
        self.muon = [int(s) for s in rng.permutation(muon_slots(slots))]

    def take_seed(self):
        """The lowest free charged slot, so that the seeds come first in slot order."""
        slot = min(self.lower)
        self.lower.remove(slot)
        return slot


def put_prong(ev, rng, slot, pt, eta, phi, threshold, sat=0):
    """A prong that is no tau seed: em set, or pT below the seed threshold."""
    em = int(pt >= threshold or rng.random() < 0.5)
    put(ev, rng, slot, pt, eta, phi, sat, em=em, vertex=1)


def tau_settings(ev, signal, pi0_pt, iso_rel, threshold, cone=65536, inner=4096):
    iso = list(ISO_DEFAULTS)
    iso[2] = threshold
    iso[5:7] = [cone, inner]
    ev["iso"] = tuple(iso)
    ev["tau"] = (signal, pi0_pt, iso_rel)
    return ev


def ev_tau_kinds(rng, slots, signal, phi0):
    """Each candidate kind inside the signal cone, and prongs and photons at both sides of its edge."""
    ev = blank()
    pools = TauPools(rng, slots)
    threshold = 500
    eta0 = int(rng.integers(-1000, 1000))
    seed = pools.take_seed()
    put_seed(ev, rng, seed, TAU, int(rng.integers(threshold, 3000)), eta0, phi0)
    if pools.lower:
        put_prong(ev, rng, pools.lower.pop(), int(rng.integers(1, threshold)), *inside(rng, eta0, phi0, signal),
                  threshold)
    if pools.upper:
        put(ev, rng, pools.upper.pop(), int(rng.integers(1, 4000)), *inside(rng, eta0, phi0, signal), em=1)
    if pools.upper:
        put(ev, rng, pools.upper.pop(), int(rng.integers(1, 4000)), *inside(rng, eta0, phi0, signal), em=0,
            vertex=1)
    if pools.lower:
        put(ev, rng, pools.lower.pop(), int(rng.integers(1, 4000)), *inside(rng, eta0, phi0, signal),
            em=int(rng.random() < 0.5), vertex=0)
    if pools.muon:
        put(ev, rng, pools.muon.pop(), int(rng.integers(1, 4000)), *inside(rng, eta0, phi0, signal), em=1, vertex=1)
    if pools.lower:
        put(ev, rng, pools.lower.pop(), 0, *inside(rng, eta0, phi0, signal), sat=1, em=1, vertex=1)
    if pools.upper:
        put(ev, rng, pools.upper.pop(), 0, *inside(rng, eta0, phi0, signal), sat=1, em=1)
    for value in (signal - 1, signal):
        for pool, is_prong in ((pools.lower, True), (pools.upper, False)):
            spot = near(rng, eta0, phi0, value) if value >= 0 and pool else None
            if spot is None:
                continue
            pt = int(rng.integers(1, threshold))
            if is_prong:
                put_prong(ev, rng, pool.pop(), pt, *spot, threshold, sat=int(rng.random() < 0.3))
            else:
                put(ev, rng, pool.pop(), pt, *spot, sat=int(rng.random() < 0.3), em=1)
    return tau_settings(ev, signal, int(rng.integers(1, 2000)), int(rng.integers(0, 256)), threshold), (1, 1)


def ev_tau_prongs(rng, slots, counts, pi0_pt, photon_pts):
    """Taus far apart with the given prong counts and photon pT."""
    ev = blank()
    pools = TauPools(rng, slots)
    threshold = 300
    signal = 2000
    seeds = [pools.take_seed() for _ in counts]
    for t, (seed, count, photon_pt) in enumerate(zip(seeds, counts, photon_pts)):
        eta0, phi0 = (-1000, 1000) if t == 0 else (1000, 3000)
        put_seed(ev, rng, seed, TAU, int(rng.integers(threshold, 5000)), eta0, phi0)
        for _ in range(count - 1):
            put_prong(ev, rng, pools.lower.pop(), int(rng.integers(1, 5000)), *inside(rng, eta0, phi0, signal),
                      threshold)
        parts = int(rng.integers(1, 4)) if photon_pt >= 3 else 1
        cuts = sorted(int(c) for c in rng.choice(np.arange(1, photon_pt), parts - 1, replace=False)) \
            if parts > 1 else []
        for low, high in zip([0] + cuts, cuts + [photon_pt]):
            if high > low:
                put(ev, rng, pools.upper.pop(), high - low, *inside(rng, eta0, phi0, signal), em=1)
    return tau_settings(ev, signal, pi0_pt, int(rng.integers(0, 256)), threshold), (1, 400)


def ring(ev, rng, pools, eta0, phi0, total, inner, cone, largest=False):
    """Neutral hadrons in the isolation ring of a seed, with pT summing to total."""
    while total > 0:
        pt = min(total, PT_MAX if largest else int(rng.integers(1, PT_MAX + 1)))
        spot = None
        while spot is None:
            spot = near(rng, eta0, phi0, int(rng.integers(inner, cone)))
        put(ev, rng, pools.upper.pop(), pt, *spot)
        total -= pt


def ev_tau_isolation(rng, slots, iso_rel):
    """A lone tau seed at the equality of the relative test, and one just past it."""
    ev = blank()
    pools = TauPools(rng, slots)
    threshold, inner, cone = 128, 4096, 65536
    for t in range(NUM_TAUS):
        eta0, phi0 = (-1000, int(rng.integers(0, 4096))) if t == 0 else (1000, int(rng.integers(0, 4096)))
        scale = int(rng.integers(1, 20))
        tau_pt = TAU_ISO_ONE * scale
        iso = iso_rel * scale + t
        put_seed(ev, rng, pools.take_seed(), TAU, tau_pt, eta0, phi0)
        ring(ev, rng, pools, eta0, phi0, iso, inner, cone)
    return tau_settings(ev, 100, 10, iso_rel, threshold, cone, inner), (1, 1)


def ev_tau_overflow(rng, slots):
    """Tau pT past 65535 with the exact isolation sum past 65535 too, and a tau of exactly 65535."""
    ev = blank()
    pools = TauPools(rng, slots)
    threshold, inner, cone, signal = 200, 4096, 65536, 400
    seeds = [pools.take_seed() for _ in range(NUM_TAUS)]

    # Tau 0: 66000 against an isolation sum of 70000
    put_seed(ev, rng, seeds[0], TAU, 468, -1000, 10)
    for _ in range(4):
        put_prong(ev, rng, pools.lower.pop(), PT_MAX, *inside(rng, -1000, 10, signal), threshold, sat=1)
    ring(ev, rng, pools, -1000, 10, 70000, inner, cone, largest=True)

    # Tau 1: 65535 from the seed, two saturated prongs and two saturated photons
    put_seed(ev, rng, seeds[1], TAU, 3, 1000, 2000)
    for _ in range(2):
        put_prong(ev, rng, pools.lower.pop(), PT_MAX, *inside(rng, 1000, 2000, signal), threshold, sat=1)
        put(ev, rng, pools.upper.pop(), PT_MAX, *inside(rng, 1000, 2000, signal), sat=1, em=1)
    return tau_settings(ev, signal, 10, TAU_ISO_ONE, 1, cone, inner), (1, 1)


def ev_tau_photons(rng, slots):
    """Photon pT past 65535, and two taus that share their members."""
    ev = blank()
    pools = TauPools(rng, slots)
    signal = 900
    seeds = [pools.take_seed() for _ in range(NUM_TAUS)]
    put_seed(ev, rng, seeds[0], TAU, 700, 0, 4094)
    put_seed(ev, rng, seeds[1], TAU, 650, 3, 2)
    for _ in range(min(5, len(pools.upper))):
        put(ev, rng, pools.upper.pop(), PT_MAX, *inside(rng, 1, 4095, signal // 4), sat=1, em=1)
    for _ in range(2):
        put_prong(ev, rng, pools.lower.pop(), 100, *inside(rng, 1, 0, signal // 4), 600)
    return tau_settings(ev, signal, PT_MAX, TAU_ISO_REL_MAX, 600, 261121, 0), (1, 100)


def ev_tau_photon_edge(rng, slots):
    """Photon pT of exactly 65535, which keeps photon_ovf clear."""
    ev = blank()
    pools = TauPools(rng, slots)
    signal = 900
    put_seed(ev, rng, pools.take_seed(), TAU, 700, -300, 1500)
    for pt in (PT_MAX, PT_MAX, PT_MAX, PT_MAX, JET_PT_MAX - 4 * PT_MAX):
        put(ev, rng, pools.upper.pop(), pt, *inside(rng, -300, 1500, signal), em=1)
    return tau_settings(ev, signal, PT_MAX, TAU_ISO_ONE, 600, 65536, 4096), (1, 100)


def ev_tau_saturated(rng, slots, together):
    """Every slot saturated, charged slots as prongs and neutral slots as photons."""
    ev = blank()
    for slot in slots:
        eta, phi = (100, 4095) if together else (int(rng.integers(-2048, 2048)), int(rng.integers(0, 4096)))
        put(ev, rng, slot, PT_MAX, eta, phi, sat=1, em=int(slot % 2 == 1), vertex=1)
    return tau_settings(ev, CONE_MAX, PT_MAX, TAU_ISO_REL_MAX, PT_MAX, CONE_MAX, 0)


def ev_tau_beside_jets(rng, slots):
    """Eight jets, all eight isolation seeds and both taus in one event."""
    ev, settings = ev_iso_quota(rng, slots)
    ev["tau"] = random_tau(rng)
    return ev, settings


def ev_tau_lone(rng, slots, seeds):
    """A locked event with the given number of tau seeds among random candidates."""
    ev = fill_random(blank(), rng, slots, (1, 1000))
    threshold = PT_MAX
    ev["pt"] = np.minimum(ev["pt"], PT_MAX - 1)
    for slot in lower_slots(slots)[:seeds]:
        put_seed(ev, rng, slot, TAU, PT_MAX, int(rng.integers(-2048, 2048)), int(rng.integers(0, 4096)), sat=1)
    iso = list(random_iso(rng))
    iso[2] = threshold
    ev["iso"] = tuple(iso)
    ev["tau"] = random_tau(rng)
    return ev, (1, 1000)


def ev_tau_pair(rng, slots, iso_rel):
    """A tau of pT 400 with an isolation sum of 100, for a settings change between two events."""
    ev = blank()
    pools = TauPools(rng, slots)
    put_seed(ev, rng, pools.take_seed(), TAU, 400, -500, 1000)
    ring(ev, rng, pools, -500, 1000, 100, 4096, 65536)
    return tau_settings(ev, 100, 10, iso_rel, 60), (1, 1)


def ev_tau_late_read(rng, slots, first_slot):
    """Two taus with photons, seeded in the given slot and the next charged slot, for a next event right behind."""
    ev = blank()
    pools = TauPools(rng, slots)
    seeds = [first_slot, min(slot for slot in pools.lower if slot > first_slot)]
    for seed in seeds:
        pools.lower.remove(seed)
    for t, seed in enumerate(seeds):
        eta0, phi0 = int(rng.integers(-1800, 1800)), int(rng.integers(0, 4096))
        put_seed(ev, rng, seed, TAU, int(rng.integers(100, 3000)), eta0, phi0)
        for _ in range(t + 1):
            put(ev, rng, pools.upper.pop(), int(rng.integers(1, 3000)), *inside(rng, eta0, phi0, 2000), em=1)
        put_prong(ev, rng, pools.lower.pop(), int(rng.integers(1, 100)), *inside(rng, eta0, phi0, 2000), 100)
    return tau_settings(ev, 2000, int(rng.integers(1, 3000)), int(rng.integers(0, 256)), 100, 20000, 0), (1, 1)


def tau_directed(rng):
    """Tau cases as (event, settings, label, follows), where follows asks for the bank of the event before
    and a start one slot after it."""
    cases = []
    for slots, where in ((ALL_SLOTS, "full"), (REDUCED_SLOTS, "reduced")):
        for signal in (1, edge_cone(rng, 2, 200), edge_cone(rng, 1000, 70000), edge_cone(rng, 150000, CONE_MAX)):
            for phi0 in (0, 4095, int(rng.integers(0, 4096))):
                cases.append((*ev_tau_kinds(rng, slots, signal, phi0), f"tau member kinds, signal {signal}, "
                              f"seed phi {phi0}, {where} slots", False))
        pi0 = int(rng.integers(2, 5000))
        prongs = [((1, 1), (pi0, pi0 - 1), pi0), ((2, 3), (0, 50), pi0), ((4, 1), (10, 0), 1),
                  ((1, 1), (PT_MAX, PT_MAX - 1), PT_MAX)]
        if where == "full":
            prongs.append(((7, 8), (5, 0), PT_MAX))
        else:
            prongs += [((7,), (5,), PT_MAX), ((8,), (0,), 1)]
        for counts, photons, pi0_pt in prongs:
            cases.append((*ev_tau_prongs(rng, slots, counts, pi0_pt, photons),
                          f"tau prongs {counts}, photon pT {photons}, TAU_PI0_PT {pi0_pt}, {where} slots", False))
        for iso_rel in (0, TAU_ISO_ONE, TAU_ISO_REL_MAX, int(rng.integers(1, 255))):
            cases.append((*ev_tau_isolation(rng, slots, iso_rel), f"tau isolation edge, TAU_ISO_REL {iso_rel}, "
                          f"{where} slots", False))
        cases.append((*ev_tau_overflow(rng, slots), f"tau pT 66000 and 65535, {where} slots", False))
        cases.append((*ev_tau_photons(rng, slots), f"tau photon pT past 65535, {where} slots", False))
        cases.append((*ev_tau_photon_edge(rng, slots), f"tau photon pT of exactly 65535, {where} slots", False))
        for seeds in (0, 1, 2, 3):
            cases.append((*ev_tau_lone(rng, slots, seeds), f"{seeds} tau seeds, {where} slots", False))
        cases.append((*ev_tau_beside_jets(rng, slots), f"taus beside eight jets, {where} slots", False))

        # The next event on the same bank sets TAU_ISO_REL from 128 to 0
        cases.append((*ev_tau_pair(rng, slots, TAU_ISO_ONE), f"tau pT 400 iso 100, TAU_ISO_REL 128, {where} slots",
                      False))
        cases.append((*ev_tau_pair(rng, slots, 0), f"tau pT 400 iso 100, TAU_ISO_REL 0 next, {where} slots", True))
        cases.append((*ev_tau_pair(rng, slots, TAU_ISO_ONE), f"tau pT 400 iso 100, TAU_ISO_REL 128 again, "
                      f"{where} slots", True))

        # Tau seeds of the next event in its first beats, right behind the last seed read
        for first in (0, 2, 0):
            cases.append((*ev_tau_late_read(rng, slots, first), f"tau seed in slot {first} one slot behind, "
                          f"{where} slots", True))
        cases.append((unlocked(rng, (1, 1), False), (1, 1), "unlocked, one slot behind two taus", True))
        cases.append((*ev_tau_late_read(rng, slots, 0), f"tau seed in slot 0 one slot behind an unlocked event, "
                      f"{where} slots", True))
    for together in (True, False):
        place = "on one spot" if together else "spread"
        cases.append((ev_tau_saturated(rng, ALL_SLOTS, together), (1, CONE_MAX), f"saturated prongs and photons "
                      f"{place}", False))
    return cases


# Calibration cases

def random_factor(rng):
    return int(rng.choice([0, 1, CAL_ONE, FACTOR_MAX, rng.integers(0, FACTOR_MAX + 1), rng.integers(600, 1600),
                           rng.integers(900, 1200)]))


def random_word(rng):
    return random_factor(rng) | random_factor(rng) << 12


def put_jet(ev, rng, free, total, eta, phi):
    """Candidates on one spot whose pT adds up to total."""
    while total > 0:
        pt = min(total, PT_MAX)
        put(ev, rng, free.pop(), pt, eta, phi)
        total -= pt


def eta_in_bin(rng, eta_bin):
    eta = eta_bin * 128 + int(rng.integers(0, 128))
    return -eta if rng.random() < 0.5 else eta


def ev_cal_jets(rng, slots, shift, specs):
    """One jet per spot for a cone of 1, each (pT, factor) in an eta bin of its own."""
    ev = blank()
    free = [int(s) for s in rng.permutation(slots)]
    cells = {}
    for i, (eta_bin, (pt, factor)) in enumerate(zip(rng.permutation(CAL_ETA_BINS), specs)):
        eta = eta_in_bin(rng, int(eta_bin))
        put_jet(ev, rng, free, pt, eta, 300 + 500 * i)
        cells[cal_cell(pt, eta, shift)] = factor
    return ev, cells


def cal_factors(rng, slots, where):
    shift = int(rng.integers(0, CAL_SHIFT_MAX + 1))
    specs = [(int(rng.integers(1, PT_MAX + 1)), factor) for factor in (0, FACTOR_MAX, CAL_ONE, 1, 0, FACTOR_MAX)]
    specs += [(int(rng.integers(1, 512)), 1), (int(rng.integers(1, PT_MAX + 1)), 2 * CAL_ONE)]
    ev, cells = ev_cal_jets(rng, slots, shift, specs)
    return ev, (1, 1), f"calibration factors 0, 1, 1024 and 4095, shift {shift}, {where} slots", cells, shift


def cal_zero_ties(rng, slots, where):
    """Jets that calibrate to pT 0 among others, formed before and after them."""
    shift = int(rng.integers(0, CAL_SHIFT_MAX + 1))
    specs = [(5000, 0), (2000, CAL_ONE), (300, 1), (100, 0), (3000, 512), (200, 3)]
    ev, cells = ev_cal_jets(rng, slots, shift, specs)
    return ev, (1, 1), f"calibrated pT 0 ties, shift {shift}, {where} slots", cells, shift


def cal_eta_edges(rng, slots, where):
    """Seeds at the eta ends and at the edges of eta bins 0, 1, 14 and 15, all in one pT bin."""
    ev = blank()
    shift = int(rng.integers(0, CAL_SHIFT_MAX + 1))
    free = [int(s) for s in rng.permutation(slots)]
    pt = int(rng.integers(1, PT_MAX + 1))
    cells = {}
    factors = rng.permutation(np.arange(200, 3000, 150))
    for i, eta in enumerate((-2048, 2047, 127, 128, -127, -128, 1919, -1920)):
        if free:
            put_jet(ev, rng, free, pt, eta, 200 + 500 * i)
            cells.setdefault(cal_cell(pt, eta, shift), int(factors[len(cells)]))
    return ev, (1, 1), f"calibration eta edges, shift {shift}, {where} slots", cells, shift


def cal_pt_edges(rng, slots, where, shift):
    """Jets at and below pT bin edges, in bin 31 and past it, as far as the slots reach."""
    ev = blank()
    free = [int(s) for s in rng.permutation(slots)]
    edge = 1 << shift
    targets = [32 * edge + int(rng.integers(0, edge)), 31 * edge]
    for k in rng.choice(np.arange(1, 31), 3, replace=False):
        targets += [int(k) * edge, int(k) * edge - 1]
    targets.append(int(rng.integers(1, 32 * edge)))
    cells = {}
    jets = 0
    factors = rng.permutation(np.arange(100, 4000, 90))
    eta = eta_in_bin(rng, int(rng.integers(CAL_ETA_BINS)))
    for target in targets:
        if target < 1 or jets == NUM_JETS or -(-target // PT_MAX) > len(free):
            continue
        put_jet(ev, rng, free, target, eta, 100 + 500 * jets)
        cells.setdefault(cal_cell(target, eta, shift), int(factors[len(cells)]))
        jets += 1
    return ev, (1, 1), f"calibration pT bin edges, shift {shift}, {where} slots", cells, shift


def cal_rounding(rng, slots, where):
    """Odd px and py at factors 512 and 1536, so that half a count rounds up for both signs."""
    shift = int(rng.integers(0, CAL_SHIFT_MAX + 1))
    specs = [(int(rng.integers(100, PT_MAX)), int(rng.choice([512, 1536]))) for _ in range(NUM_JETS)]
    ev, cells = ev_cal_jets(rng, slots, shift, specs)
    for slot in np.flatnonzero(ev["pt"]):
        limit = int(ev["pt"][slot]) // 2
        ev["px"][slot] = int(rng.integers(-limit, limit)) | 1
        ev["py"][slot] = int(rng.integers(-limit, limit)) | 1
    return ev, (1, 1), f"calibration rounding of odd px and py, shift {shift}, {where} slots", cells, shift


def cal_overflow(rng, slots, where):
    """Record pT that overflows only after calibration, and one that calibration brings back."""
    shift = int(rng.integers(0, CAL_SHIFT_MAX + 1))
    specs = [(20000, FACTOR_MAX), (70000, 512), (JET_PT_MAX, CAL_ONE), (JET_PT_MAX + 1, CAL_ONE - 1)]
    ev, cells = ev_cal_jets(rng, slots, shift, specs)
    return ev, (1, 1), f"calibrated pT past 65535, shift {shift}, {where} slots", cells, shift


def cal_full_scale(rng, together):
    """Every slot at full pT and |px| = |py| = pT + 2, every jet at factor 4095."""
    ev = blank()
    shift = int(rng.integers(0, CAL_SHIFT_MAX + 1))
    free = [int(s) for s in rng.permutation(ALL_SLOTS)]
    cells = {}
    spots = 1 if together else NUM_JETS
    for i in range(spots):
        eta = eta_in_bin(rng, int(rng.integers(CAL_ETA_BINS)))
        total = PT_MAX * (SLOTS // spots)
        put_jet(ev, rng, free, total, eta, 500 * i)
        cells[cal_cell(total, eta, shift)] = FACTOR_MAX
    ev["px"][:] = -(PT_MAX + 2)
    ev["py"][:] = PT_MAX + 2
    ev["ht"] = (0, HT_ETA_MAX)
    place = "on one spot" if together else "in eight jets"
    return ev, (1, 1), f"calibrated full scale {place}, shift {shift}", cells, shift


def cal_directed(rng):
    cases = []
    for slots, where in ((ALL_SLOTS, "full"), (REDUCED_SLOTS, "reduced")):
        cases.append(cal_factors(rng, slots, where))
        cases.append(cal_zero_ties(rng, slots, where))
        cases.append(cal_eta_edges(rng, slots, where))
        for shift in (0, 3, CAL_SHIFT_DEFAULT, 9, 12, CAL_SHIFT_MAX):
            cases.append(cal_pt_edges(rng, slots, where, shift))
        cases.append(cal_rounding(rng, slots, where))
        cases.append(cal_overflow(rng, slots, where))
    for together in (True, False):
        cases.append(cal_full_scale(rng, together))
    return cases


def with_ht(case, ht):
    ev, settings = case
    ev["ht"] = ht
    return ev, settings


def directed(rng):
    """Each case as (event, settings, label); the reduced slots get their own copy of most."""
    cases = []
    for slots, where in ((ALL_SLOTS, "full"), (REDUCED_SLOTS, "reduced")):
        cases.append((*ev_ties(rng, slots), f"ties, {where} slots"))
        cases.append((*ev_adjacent_tie(rng, slots), f"adjacent seed ties, {where} slots"))
        cases.append((*ev_seam(rng, slots), f"phi seam, {where} slots"))
        for cone in (edge_cone(rng, 2, 200), edge_cone(rng, 1000, 70000), edge_cone(rng, 150000, CONE_MAX), 1):
            cases.append((*ev_cone_edge(rng, slots, cone), f"cone edge {cone}, {where} slots"))
        cases.append((*ev_many_seeds(rng, slots), f"twelve seeds, {where} slots"))
        for ht in ((0, HT_ETA_MAX), (HT_PT_MAX, HT_ETA_MAX), (0, 0), (1100, 600)):
            cases.append((*with_ht(ev_many_seeds(rng, slots), ht), f"twelve seeds, HT {ht[0]} {ht[1]}, {where} slots"))
        for ht in ((500, 700), (HT_PT_DEFAULT, HT_ETA_MAX), (PT_MAX, 0), (1, 2046), (2, 1)):
            cases.append((*ev_ht_edges(rng, slots, *ht), f"HT edges {ht[0]} {ht[1]}, {where} slots"))
        cases.append((*ev_overflow_edge(rng, slots), f"pT 65535 and 65536, {where} slots"))
        cases.append((*ev_seed_threshold(rng, slots), f"seed threshold, {where} slots"))
        for seed, cone in ((1, 1), (1, CONE_MAX), (PT_MAX, 1), (PT_MAX, CONE_MAX), (1, 2), (2, 200)):
            cases.append((*ev_extremes(rng, slots, seed, cone), f"settings {seed} {cone}, {where} slots"))
    for seed, cone in ((PT_MAX, CONE_MAX), (PT_MAX, 1), (1, 65536), (PT_MAX, 20000)):
        for together in (True, False):
            place = "on one spot" if together else "spread"
            cases.append((ev_saturated(rng, ALL_SLOTS, together), (seed, cone),
                          f"saturated {place}, settings {seed} {cone}"))
    for slots, where in ((ALL_SLOTS, "full"), (REDUCED_SLOTS, "reduced")):
        for kind, name in ISO_NAMES.items():
            cone, inner = edge_cone(rng, 1000, 70000), edge_cone(rng, 2, 200)
            cases.append((*ev_iso_ring(rng, slots, kind, cone, inner), f"{name} ring {inner} {cone}, {where} slots"))
        cone = edge_cone(rng, 150000, CONE_MAX)
        cases.append((*ev_iso_ring(rng, slots, ELECTRON, cone, 0), f"electron ring 0 {cone}, {where} slots"))
        cone = edge_cone(rng, 2, 200)
        cases.append((*ev_iso_ring(rng, slots, TAU, cone, cone), f"tau ring {cone} {cone}, {where} slots"))
        cases.append((*ev_iso_ring(rng, slots, PHOTON, cone, cone + 40), f"photon ring {cone + 40} {cone}, {where} slots"))
        cases.append((*ev_iso_quota(rng, slots), f"isolation quotas, {where} slots"))
        cases.append((*ev_iso_overflow(rng, slots), f"isolation sums 81915 and 65535, {where} slots"))
        cases.append((*ev_iso_none(rng, slots), f"no isolation seed, {where} slots"))
    for seed, cone in ((1, CONE_MAX), (1, 1)):
        for together in (True, False):
            place = "on one spot" if together else "spread"
            cases.append((ev_full_scale(rng, together), (seed, cone), f"full-scale px and py {place}, settings {seed} {cone}"))
    cases.append((blank(), (1, CONE_MAX), "empty event"))
    return cases


def unlocked(rng, settings, empty):
    ev = blank() if empty else fill_random(blank(), rng, ALL_SLOTS, settings)
    ev["locked"] = 0
    ev["kind"] = "unlocked, empty" if empty else "unlocked"
    return ev


# Schedule

class Plan:
    def __init__(self, rng):
        self.rng = rng
        self.events = []
        self.clears = []
        self.resets = []
        self.slot = int(rng.integers(0, 1 << 16))
        self.event_num = int(rng.integers(0, 1 << 16))
        self.last_settings = [random_settings(rng), random_settings(rng)]
        self.bank_switches = 0
        self.tables = [[None] * CAL_WORDS for _ in range(2)]
        self.ops = []

    def random_ht(self, ev):
        """HT settings, often on the pT or |eta| edge of one of the event's own jets."""
        rng = self.rng
        ht_pt = int(rng.choice([0, HT_PT_DEFAULT, rng.integers(1, 300), rng.integers(100, 5000),
                                rng.integers(1000, 100000), rng.integers(0, HT_PT_MAX + 1), HT_PT_MAX]))
        ht_eta = int(rng.choice([HT_ETA_MAX, 0, rng.integers(0, 2048), rng.integers(0, 200),
                                 rng.integers(1500, 2048)]))
        jets = [jet for jet in cluster(ev, FILLED["full"], Coverage(), self.tables[ev["bank"]]) if jet.members > 0]
        if jets and rng.random() < 0.35:
            jet = jets[int(rng.integers(len(jets)))]
            ht_pt = min(jet.cal_pt + int(rng.choice([0, 1])), HT_PT_MAX)
        if jets and rng.random() < 0.35:
            jet = jets[int(rng.integers(len(jets)))]
            ht_eta = min(max(abs(jet.eta) - int(rng.choice([0, 1])), 0), HT_ETA_MAX)
        return ht_pt, ht_eta

    def random_cal(self, bank):
        """Calibration settings, on only once the bank's table is written."""
        rng = self.rng
        shift = int(rng.choice([CAL_SHIFT_DEFAULT, 0, CAL_SHIFT_MAX, rng.integers(0, CAL_SHIFT_MAX + 1),
                                rng.integers(0, 8)]))
        written = all(word is not None for word in self.tables[bank])
        return int(written and rng.random() < 0.75), shift

    # Table port

    @property
    def last_op(self):
        return self.ops[-1][0] if self.ops else -1

    def in_lookup(self, cycle, bank):
        """An event with calibration on may read the bank's table in this cycle."""
        return any(e["bank"] == bank and e["cal"][0] and e["t"] <= cycle <= e["t"] + JETS_DELAY
                   for e in self.events[-8:])

    def port(self, bank, addr, word=None, not_before=0, deadline=None):
        """Write a word, or read one back when word is None, in the first cycle the bank is free."""
        cycle = max(not_before, self.last_op + 1)
        while self.in_lookup(cycle, bank):
            cycle += 1
        if deadline is not None and cycle >= deadline:
            return None
        if word is None:
            if self.tables[bank][addr] is None:
                sys.exit(f"gen: a read of the unwritten table word {addr} of bank {bank}")
            self.ops.append((cycle, 0, bank, addr, self.tables[bank][addr]))
        else:
            self.tables[bank][addr] = word
            self.ops.append((cycle, 1, bank, addr, word))
        return cycle

    def free_cycles(self, bank, start, end):
        return sum(not self.in_lookup(c, bank) for c in range(max(start, self.last_op + 1), end))

    def rewrite(self, t, count, reads):
        """Write and read back random table words in the slot after t, on a bank that no lookup uses."""
        rng = self.rng
        banks = [b for b in (0, 1) if self.free_cycles(b, t, t + SLOT_CYCLES) >= count + reads]
        if not banks:
            return
        bank = banks[int(rng.integers(len(banks)))]
        for n in range(count + reads):
            addr = int(rng.integers(CAL_WORDS))
            word = random_word(rng) if n < count or self.tables[bank][addr] is None else None
            self.port(bank, addr, word, not_before=t, deadline=t + SLOT_CYCLES)

    def add_calibrated(self, t, case):
        """Place a calibrated case at cycle t or a slot later, after writing its factors into its bank."""
        ev, settings, label, cells, shift = case
        while True:
            for bank in ([0, 1] if self.rng.random() < 0.5 else [1, 0]):
                if any((e["seed"], e["cone"]) != settings for e in self.in_flight(t, bank)):
                    continue
                words = {}
                for (addr, odd), factor in sorted(cells.items()):
                    words[addr] = with_factor(words.get(addr, self.tables[bank][addr]), odd, factor)
                if self.free_cycles(bank, 0, t) >= len(words):
                    for addr, word in words.items():
                        self.port(bank, addr, word, deadline=t)
                    return self.add(t, lambda st, e=ev: e, settings=settings, label=label, bank=bank,
                                    cal=(1, shift))
            t += SLOT_CYCLES

    def in_flight(self, t, bank):
        return [e for e in self.events[-4:] if e["bank"] == bank and e["t"] <= t <= e["t"] + JETS_DELAY]

    def random_tau(self, ev):
        """Tau settings, often on an edge of one of the event's own taus."""
        rng = self.rng
        signal, pi0_pt, iso_rel = random_tau(rng)
        entries, exact = isolation(ev, FILLED["full"], Coverage())
        seeds = [entries[ISO_FIRST[TAU] + t][1] for t in range(NUM_TAUS) if entries[ISO_FIRST[TAU] + t][0] == TAU]
        if not seeds:
            return signal, pi0_pt, iso_rel
        seed = seeds[int(rng.integers(len(seeds)))]
        dr2, _ = distances(ev["eta"], ev["phi"])
        kinds = (ev["pt"] > 0) & (((ev["ctype"] == CHARGED) & (ev["vertex"] == 1)) |
                                  ((ev["ctype"] == NEUTRAL) & (ev["em"] == 1)))
        kinds[seed] = False
        if kinds.any() and rng.random() < 0.3:
            other = int(rng.choice(np.flatnonzero(kinds)))
            signal = int(np.clip(dr2[seed][other] + rng.choice([0, 1]), 1, CONE_MAX))
        ev["tau"] = (signal, pi0_pt, iso_rel)
        taus = [tau for tau in hadronic_taus(ev, FILLED["full"], entries, exact, Coverage()) if tau[2] == 1]
        if taus and rng.random() < 0.3:
            photon_pt = taus[int(rng.integers(len(taus)))][6]
            pi0_pt = int(np.clip(photon_pt + rng.choice([0, 1]), 1, PT_MAX))
        return signal, pi0_pt, iso_rel

    def add(self, t, build, settings=None, label=None, locked=1, bank=None, cal=None):
        """Place an event at cycle t on a bank whose settings do not change under another event."""
        rng = self.rng
        banks = [0, 1] if rng.random() < 0.5 else [1, 0]
        if bank is not None:
            if any((e["seed"], e["cone"]) != settings for e in self.in_flight(t, bank)):
                sys.exit(f"gen: bank {bank} is not free for '{label}' at cycle {t}")
        elif settings is not None:
            for b in banks:
                if all((e["seed"], e["cone"]) == settings for e in self.in_flight(t, b)):
                    bank = b
                    break
            if bank is None:
                sys.exit(f"gen: no bank free for '{label}' at cycle {t}")
        else:
            bank = banks[0]
            busy = self.in_flight(t, bank)
            if busy:
                settings = (busy[0]["seed"], busy[0]["cone"])
            elif rng.random() < 0.4:
                settings = self.last_settings[bank]
            else:
                settings = random_settings(rng)
        self.last_settings[bank] = settings
        ev = build(settings)
        ev.update(t=t, bank=bank, seed=settings[0], cone=settings[1], slot=self.slot,
                  event_num=self.event_num, lost=0, orphan=0, cut=0)
        if label:
            ev["kind"] = label
        if not locked:
            ev["locked"] = 0
        ev["cal"] = cal if cal is not None else self.random_cal(bank)
        if ev["cal"][0]:
            if any(op[0] >= t and op[2] == bank for op in self.ops):
                sys.exit(f"gen: the table of bank {bank} is written under '{ev['kind']}' at cycle {t}")
            # Keep |px| and |py| within the pT + 2 of a rotation, as the calibrated widths assume
            bound = ev["pt"] + 2
            ev["px"] = np.clip(ev["px"], -bound, bound)
            ev["py"] = np.clip(ev["py"], -bound, bound)
        if "ht" not in ev:
            ev["ht"] = self.random_ht(ev)
        if "iso" not in ev:
            ev["iso"] = random_iso(rng)
        if "tau" not in ev:
            ev["tau"] = self.random_tau(ev)
        if self.events and self.events[-1]["bank"] != bank and self.events[-1]["ht"] != ev["ht"]:
            self.bank_switches += 1
        self.slot = (self.slot + 1 + int(rng.random() < 0.1)) % (1 << 16)
        self.event_num = (self.event_num + 1) % (1 << 16)
        self.events.append(ev)
        return ev

    def random_event(self, t, slots=ALL_SLOTS):
        return self.add(t, lambda st: fill_random(blank(), self.rng, slots, st))

    def clear(self, cycle, orphan):
        self.clears.append(cycle)
        for ev in self.events:
            if not ev["lost"] and ev["t"] <= cycle <= ev["t"] + JETS_DELAY:
                ev.update(lost=1, cut=cycle, orphan=orphan)

    def reset(self, start, length):
        self.resets.append((start, start + length))
        for ev in self.events:
            if not ev["lost"] and ev["t"] < start <= ev["t"] + JETS_DELAY:
                ev.update(lost=1, cut=start - 1, orphan=0)
        return start + length


def build_plan(rng):
    plan = Plan(rng)
    t = 0

    # Directed cases, mostly back to back
    for ev, settings, label in directed(rng):
        plan.add(t, lambda st, e=ev: e, settings=settings, label=label)
        t += SLOT_CYCLES if rng.random() < 0.8 else SLOT_CYCLES + int(rng.integers(1, 70))

    # Tau cases, some on the bank of the event one slot before
    for ev, settings, label, follows in tau_directed(rng):
        if follows:
            last = plan.events[-1]
            t = last["t"] + SLOT_CYCLES
            plan.add(t, lambda st, e=ev: e, settings=settings, label=label, bank=last["bank"])
        else:
            plan.add(t, lambda st, e=ev: e, settings=settings, label=label)
        t += SLOT_CYCLES if rng.random() < 0.8 else SLOT_CYCLES + int(rng.integers(1, 70))
    for empty in (False, True, False):
        plan.add(t, lambda st, e=empty: unlocked(rng, st, e), locked=0)
        t += SLOT_CYCLES
    print(f"gen: {len(plan.events)} directed events with calibration off and the tables unwritten")

    # Write both tables through the port beside events with calibration off, then read words back
    cycle = t
    for _ in range(FILL_EVENTS):
        plan.add(t, lambda st: fill_random(blank(), rng, ALL_SLOTS, st), cal=(0, int(rng.integers(0, 16))))
        t += SLOT_CYCLES
    for n in rng.permutation(2 * CAL_WORDS):
        cycle = plan.port(int(n) // CAL_WORDS, int(n) % CAL_WORDS, random_word(rng),
                          not_before=cycle + int(rng.integers(0, 2)))
    for _ in range(FILL_READS):
        plan.port(int(rng.integers(2)), int(rng.integers(CAL_WORDS)), not_before=plan.last_op + int(rng.integers(1, 4)))
    t = max(t, plan.last_op + 1)
    print(f"gen: {len(plan.ops)} table writes and reads")

    # Calibrated cases, each after its factors are written into its bank
    for case in cal_directed(rng):
        t = plan.add_calibrated(t, case)["t"] + SLOT_CYCLES

    # The next event on the same bank changes JET_CAL_SHIFT, then JET_CAL_ENABLE
    for cal in ((1, CAL_SHIFT_MAX), (0, 0)):
        first = plan.add_calibrated(t, cal_factors(rng, ALL_SLOTS, "full"))
        t = first["t"] + SLOT_CYCLES
        ev, settings, _, _, _ = cal_factors(rng, ALL_SLOTS, "full")
        plan.add(t, lambda st, e=ev: e, settings=(first["seed"], first["cone"]), bank=first["bank"], cal=cal,
                 label=f"JET_CAL_ENABLE {cal[0]} and JET_CAL_SHIFT {cal[1]} one slot behind on the same bank")
        t += SLOT_CYCLES
    print(f"gen: {len(plan.events)} events after the calibrated cases")

    # Random events at full occupancy, on the reduced slots too, with table words rewritten between
    for i in range(RANDOM_FULL):
        plan.random_event(t, REDUCED_SLOTS if i % 5 == 4 else ALL_SLOTS)
        if rng.random() < 0.3:
            plan.rewrite(t, int(rng.integers(1, 16)), int(rng.integers(0, 4)))
        t += SLOT_CYCLES
    # Random events with gaps, some unlocked
    for i in range(RANDOM_GAPS):
        if i % 10 == 3:
            plan.add(t, lambda st: unlocked(rng, st, False), locked=0)
        else:
            plan.random_event(t)
        t += SLOT_CYCLES + int(rng.choice([1, 2, 17, 47, 48, 49, 64, 100, 200]))
    print(f"gen: {len(plan.events)} events before the clears")

    # A clear at every offset of an event. In the regular form the next events keep the slot
    # pattern; in the tight form the next token comes in the cycle after the clear, or a slot
    # after the last lost token if that is later.
    variants = [(d, "regular") for d in CLEAR_OFFSETS]
    variants += [(d, "tight") for d in CLEAR_OFFSETS if d >= SLOT_CYCLES - 1]
    for n, (offset, form) in enumerate(variants):
        target = plan.random_event(t)
        clear = t + offset
        if form == "regular":
            t += SLOT_CYCLES
            while t <= clear:
                plan.random_event(t)
                t += SLOT_CYCLES
        else:
            t = max(clear + 1, t + SLOT_CYCLES)
        plan.clear(clear, orphan=int(n % 3 == 1))
        target["kind"] = f"random, clear at +{offset} ({form})"
        follower = plan.random_event(t)
        follower["kind"] = f"random, first after a clear at +{offset} ({form})"
        t += SLOT_CYCLES
        plan.random_event(t)
        t += SLOT_CYCLES
    print(f"gen: {len(plan.clears)} clears")

    # Resets in mid-traffic, counted from the second of two events, each followed by a token in
    # the first cycle after it
    for offset, length in ((10, 7), (54, 1), (70, 4), (JETS_DELAY - 1, 2)):
        plan.random_event(t)
        plan.random_event(t + SLOT_CYCLES)
        t = plan.reset(t + SLOT_CYCLES + offset, length)
        plan.random_event(t)["kind"] = "random, first after a reset"
        t += SLOT_CYCLES
        plan.random_event(t)
        t += SLOT_CYCLES
    return plan


# Files

def check_ports(plan, cov):
    """Every port access falls outside the lookups of its bank and outside the resets."""
    cycles = [op[0] for op in plan.ops]
    if cycles != sorted(set(cycles)):
        sys.exit("gen: table accesses out of order or two in one cycle")
    for cycle, write, bank, _, _ in plan.ops:
        if any(start - 1 <= cycle <= end for start, end in plan.resets):
            sys.exit(f"gen: a table access at cycle {cycle} meets a reset")
        flight = [e for e in plan.events if e["t"] <= cycle <= e["t"] + JETS_DELAY]
        if any(e["bank"] == bank and e["cal"][0] for e in flight):
            sys.exit(f"gen: a table access at cycle {cycle} meets a lookup of bank {bank}")
        cov.hit("table read", not write)
        cov.hit("table write beside a lookup of the other bank",
                write and any(e["bank"] != bank and e["cal"][0] and e["locked"] for e in flight))
        cov.hit("table write beside an event with calibration off on its bank",
                write and any(e["bank"] == bank and not e["cal"][0] and e["locked"] for e in flight))


def write(outdir, plan):
    cov = {name: Coverage() for name in CONFIGS}
    clears = Coverage()
    ports = Coverage()
    rng = plan.rng
    check_ports(plan, ports)
    lines = [f"{len(plan.events)} {len(plan.clears)} {len(plan.resets)} {len(plan.ops)}"]
    lines += [f"C {c}" for c in plan.clears]
    lines += [f"R {s} {e}" for s, e in plan.resets]
    lines += [f"P {cycle} {write} {bank} {addr} {word}" for cycle, write, bank, addr, word in plan.ops]

    # Replay the table writes up to each event's start
    tables = [[None] * CAL_WORDS for _ in range(2)]
    done = 0
    lost = 0
    for n, ev in enumerate(plan.events):
        while done < len(plan.ops) and plan.ops[done][0] < ev["t"]:
            _, write_op, bank, addr, word = plan.ops[done]
            if write_op:
                tables[bank][addr] = word
            done += 1
        table = tables[ev["bank"]]
        previous = plan.events[n - 1] if n > 0 and not plan.events[n - 1]["lost"] else None
        behind = plan.events[n + 1] if n + 1 < len(plan.events) else None
        lost += ev["lost"]
        iso = " ".join(str(v) for v in ev["iso"] + ev["tau"])
        lines.append(f"E {ev['t']} {ev['slot']} {ev['event_num']} {ev['locked']} {ev['bank']} {ev['seed']} "
                     f"{ev['cone']} {ev['ht'][0]} {ev['ht'][1]} {iso} {ev['cal'][0]} {ev['cal'][1]} {ev['lost']} "
                     f"{ev['orphan']} {ev['cut']} {ev['kind']}")
        for k in range(BEATS):
            halves = []
            for slot in (2 * k, 2 * k + 1):
                halves += [rng.bytes(16).hex()] + [int(ev[key][slot]) for key in
                                                   ("ctype", "pt", "eta", "phi", "sat", "em", "vertex", "px",
                                                    "py")]
            lines.append("B " + " ".join(str(v) for v in halves))
        for name, tag in (("full", "J"), ("reduced", "K")):
            seen = Coverage() if ev["lost"] else cov[name]
            jets = cluster(ev, FILLED[name], seen, table)
            for jet in jets:
                lines.append(f"{tag} " + " ".join(str(v) for v in jet))
            lines.append(f"{tag}H " + " ".join(str(v) for v in ht_sums(jets, *ev["ht"], seen)))
            entries, exact = isolation(ev, FILLED[name], seen)
            lines.append(f"{tag}I " + " ".join(str(v) for entry in entries for v in entry))
            seen.hit("isolation beside eight jets", all(jet.members for jet in jets) and any(e[0] for e in entries))
            taus = hadronic_taus(ev, FILLED[name], entries, exact, seen)
            lines.append(f"{tag}T " + " ".join(str(v) for tau in taus for v in tau))
            seen.hit("two taus beside eight jets and eight isolation seeds",
                     all(jet.members for jet in jets) and all(e[0] for e in entries))
            seen.hit("tau settings of the next event changed on the same bank",
                     behind is not None and behind["bank"] == ev["bank"] and behind["t"] == ev["t"] + SLOT_CYCLES
                     and behind["tau"] != ev["tau"] and any(tau[8] or tau[0] for tau in taus))
            seen.hit("calibration settings of the next event changed on the same bank",
                     behind is not None and behind["bank"] == ev["bank"] and behind["t"] == ev["t"] + SLOT_CYCLES
                     and behind["cal"] != ev["cal"] and ev["cal"][0] and any(jet.members for jet in jets))
            if previous is not None and ev["t"] == previous["t"] + SLOT_CYCLES and entries[ISO_FIRST[TAU]][1] == 0:
                seen.hit("tau seed in slot 0 one slot behind two taus",
                         entries[ISO_FIRST[TAU]][0] == TAU and
                         all(e[0] == TAU for e in isolation(previous, FILLED[name], Coverage())[0][ISO_FIRST[TAU]:]))
        entries, _ = isolation(ev, FILLED["full"], Coverage())
        if ev["lost"] and any(e[0] for e in entries):
            cut = ev["cut"] - ev["t"]
            clears.hit("clear during the isolation requests", REQUEST_CUTS[0] <= cut <= REQUEST_CUTS[1])
            clears.hit("clear during the isolation sums", REQUEST_CUTS[1] < cut <= REQUEST_CUTS[1] + 8)
        if ev["lost"] and entries[ISO_FIRST[TAU]][0] == TAU:
            cut = ev["cut"] - ev["t"]
            clears.hit("clear during the tau requests", TAU_CUTS[0] <= cut <= TAU_CUTS[1])
            clears.hit("clear after the tau requests", TAU_CUTS[1] < cut <= TAU_CUTS[2])
    with open(outdir / "events.txt", "w") as out:
        out.write("\n".join(lines) + "\n")

    required = ["seed tie to the lower slot", "seed at exactly JET_SEED_PT", "member at dR2 = cone - 1",
                "outsider at dR2 = cone", "member across the phi seam", "clamped delta outside",
                "pt 0 inside the cone", "claimed slot inside a later cone", "member below JET_SEED_PT", "pt_ovf",
                "pT 65535 without pt_ovf", "sat member", "seeds left after eight jets", "eight jets",
                "no jet", "sort tie", "sort reorders", "JET_SEED_PT 1", "JET_SEED_PT 16383", "JET_CONE_DR2 1",
                "JET_CONE_DR2 261121", "bank 0", "bank 1", "unlocked event",
                "HT jet at exactly HT_JET_PT", "jet at HT_JET_PT - 1 left out", "HT jet at |eta| = HT_JET_ETA",
                "|eta| = HT_JET_ETA + 1 left out", "HT jet at eta = -HT_JET_ETA", "jet at eta -2048 left out",
                "HT jet at eta 2047", "HT takes every jet", "HT takes no jet", "HT takes some jets",
                "HT of eight jets", "HT_JET_PT 0", "HT_JET_PT 2097151", "HT_JET_ETA 0", "HT_JET_ETA 2047",
                "HT px and py negative", "electron seed", "photon seed", "tau seed", "electrons past the quota",
                "photons past the quota", "taus past the quota", "no isolation seed", "electron at exactly its threshold",
                "photon at exactly its threshold", "tau at exactly its threshold", "electron below its threshold",
                "em track without vertex", "em candidate that is no neutral", "ring member at dR2 = inner",
                "outsider at dR2 = inner - 1", "ring member at dR2 = cone - 1", "outsider at dR2 = cone",
                "inner 0 with a member on the seed", "inner at or past the cone", "ring member across the phi seam",
                "saturated ring member", "pt 0 inside the ring", "isolation sum past 65535",
                "isolation sum of exactly 65535", "isolation beside eight jets",
                "prong member besides the seed", "photon member", "neutral hadron inside the signal cone",
                "charged without vertex inside the signal cone", "muon slot with em and vertex inside the signal cone",
                "pt 0 prong inside the signal cone", "pt 0 photon inside the signal cone",
                "tau member at dR2 = signal - 1", "prong or photon at dR2 = signal left out",
                "tau member across the phi seam", "clamped prong or photon outside a signal of 261121", "1 prongs",
                "2 prongs", "3 prongs", "4 prongs", "7 prongs", "more than 7 prongs",
                "one prong, photon pT = TAU_PI0_PT",
                "one prong, photon pT = TAU_PI0_PT - 1", "one prong, no photon", "three prongs with photons",
                "isolated at equality", "not isolated, just past equality", "isolated tau", "tau not isolated",
                "exact iso decides against the saturated one", "TAU_ISO_REL 0", "TAU_ISO_REL 128", "TAU_ISO_REL 255",
                "sat tau member", "tau pT past 65535", "tau pT of exactly 65535", "photon pT past 65535",
                "photon pT of exactly 65535",
                "TAU_SIGNAL_DR2 1", "TAU_SIGNAL_DR2 261121", "TAU_PI0_PT 1", "TAU_PI0_PT 16383", "no tau", "one tau",
                "two taus", "taus sharing a member", "two taus beside eight jets and eight isolation seeds",
                "tau settings of the next event changed on the same bank",
                "tau seed in slot 0 one slot behind two taus",
                "calibration on", "calibration off", "factor 1024 with calibration off", "factor 0", "factor 1",
                "factor 4095", "factor 1024 from the table", "eta -2048", "eta 2047", "eta 127", "eta 128", "eta -127",
                "eta -128", "eta bins 14 and 15 at |eta| 1919 and 1920", "pT at a bin edge", "pT one below a bin edge",
                "pT in bin 31", "pT past bin 31", "odd pT bin", "even pT bin", "JET_CAL_SHIFT 0", "JET_CAL_SHIFT 15",
                "calibrated pT 0 from a nonzero pT", "two jets tied at calibrated pT 0",
                "calibration reorders the jets", "pt_ovf only after calibration", "pt_ovf cleared by calibration",
                "negative px rounds half up", "positive px rounds half up",
                "HT jet at exactly HT_JET_PT after calibration",
                "calibration settings of the next event changed on the same bank"]
    for name in CONFIGS:
        full_only = ["96 members", "HT px beyond 22 bits", "HT beyond 22 bits"] if name == "full" else []
        cov[name].require(required + full_only, name)
    clears.require(["clear during the isolation requests", "clear during the isolation sums",
                    "clear during the tau requests", "clear after the tau requests"], "clears")
    ports.require(["table read", "table write beside a lookup of the other bank",
                   "table write beside an event with calibration off on its bank"], "ports")
    print(f"gen: {plan.bank_switches} bank switches with new HT settings")
    if plan.bank_switches == 0:
        sys.exit("gen: no bank switch with new HT settings")
    span = plan.events[-1]["t"] + JETS_DELAY + 1
    print(f"gen: {len(plan.events)} events, {lost} lost to a clear or reset, over {span} cycles")


def main():
    outdir = Path(sys.argv[1])
    outdir.mkdir(parents=True, exist_ok=True)
    # Shift the stream for every run seed but 1
    run_seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    seed = SEED + 1000 * (run_seed - 1)
    rng = np.random.default_rng(seed)
    write(outdir, build_plan(rng))


if __name__ == "__main__":
    main()
