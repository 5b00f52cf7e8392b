#!/usr/bin/env python3
"""Hadronic tau events of the top-level tests"""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "tests"))
from gen_events import SATURATED, Generator, link_caps, neutral_raw_pt, pack, write  # noqa: E402

# Settings of bank variant 0 of tau_edges and tau_switch, and the reset isolation bounds of taus.
# Both tests take LINK_DR2 0 and CONE_DR2 0, so no track links to a cluster that it does not sit
# on and every cluster has an empty pile-up sum.
TAU_EDGE_SIGNAL = 2501
TAU_EDGE_PI0 = 40
TAU_EDGE_REL = 128
ISO_TAU_PT = 60
ISO_TAU_INNER = 4096
ISO_TAU_CONE = 65536
MUON_DR2 = 256

# Weight of a cluster in zone 3 (|eta| 1500 and above) at table index 0 of bank variant 0
ZONE3_WEIGHT = 111


def distance(first, second):
    """Clamped dR2 of the Jets section, with the phi seam."""
    deta = min(abs(first[0] - second[0]), 511)
    dphi = (first[1] - second[1]) % 4096
    dphi = min(abs(dphi - 4096 if dphi >= 2048 else dphi), 511)
    return deta * deta + dphi * dphi


class TauSites:
    """Objects of one event placed around tau seeds, with the vertex at z0 0.

    Tracks on the vertex carry their own pT. Photons and neutral hadrons sit at
    |eta| 1500 or above, so with an empty pile-up sum their weight is
    ZONE3_WEIGHT. Muons stay more than 16 counts from every track, so no track
    claims one.
    """

    def __init__(self, rng, phi_base=None):
        self.rng = rng
        self.words = [[] for _ in range(5)] + [[pack(0, 0, 0, 0, 0, 7)]]
        self.tracks = []
        self.muons = []
        self.phi_base = int(rng.integers(0, 4096)) if phi_base is None else phi_base

    def place(self, eta, phi):
        return int(eta), (self.phi_base + int(phi)) % 4096

    def track(self, pt, eta, phi, z0=None, em=0):
        eta, phi = self.place(eta, phi)
        link = 0 if len(self.words[0]) <= len(self.words[1]) else 1
        z0 = int(self.rng.integers(-5, 6)) if z0 is None else z0
        self.words[link].append(pack(pt, eta, phi, z0, int(self.rng.integers(0, 2)), 7))
        self.tracks.append((eta, phi))
        if em:
            # An em cluster exactly on the track links to it and adds nothing
            self.words[2 if len(self.words[2]) <= len(self.words[3]) else 3].append(
                pack(pt, eta, phi, 0, 0, 7, 1))

    def cluster(self, raw, eta, phi, em):
        eta, phi = self.place(eta, phi)
        link = 2 if len(self.words[2]) <= len(self.words[3]) else 3
        self.words[link].append(pack(raw, eta, phi, 0, 0, 7, em))

    def photon(self, weighted, eta, phi):
        self.cluster(neutral_raw_pt(weighted, ZONE3_WEIGHT), eta, phi, 1)

    def hadron(self, weighted, eta, phi):
        self.cluster(neutral_raw_pt(weighted, ZONE3_WEIGHT), eta, phi, 0)

    def muon(self, pt, eta, phi):
        self.muons.append(self.place(eta, phi))
        self.words[4].append(pack(pt, *self.place(eta, phi), 0, 0, 7))

    def pileup(self, pt, eta, phi):
        self.track(pt, eta, phi, z0=200)

    def check(self):
        for muon in self.muons:
            for track in self.tracks:
                if distance(muon, track) <= MUON_DR2:
                    raise SystemExit(f"gen_tau_events: muon at {muon} near track at {track}")
        return self.words


class TauEdges(TauSites):
    """One event of tau_edges, for the settings TAU_EDGE_* of bank variant 0."""

    def __init__(self, rng, number):
        super().__init__(rng)
        self.number = number

    def event(self):
        [self.signal_bound, self.pi0_bound, self.isolation_bound, self.three_and_four,
         self.past_seven, self.overflow, self.no_seed, self.one_seed,
         self.shared][self.number % 9]()
        return self.check()

    def signal_bound(self):
        """Members at dR2 TAU_SIGNAL_DR2 - 1 and candidates of member kind at the bound."""
        self.track(300, 1600, 0)
        self.track(20, 1650, 0)
        self.track(21, 1599, 50)
        self.photon(15, 1600, -50)
        self.photon(16, 1550, -1)

        # Candidates inside the cone that are never members
        self.hadron(30, 1620, 20)
        self.pileup(80, 1580, -20)
        self.muon(25, 1570, 30)

    def pi0_bound(self):
        """Photon pT exactly at TAU_PI0_PT on one tau and one below it on the other."""
        self.track(400, 1600, 0)
        self.photon(25, 1620, 10)
        self.photon(TAU_EDGE_PI0 - 25, 1590, -20)
        self.track(300, 1650, 1200)
        self.photon(TAU_EDGE_PI0 - 1, 1660, 1230)

    def isolation_bound(self):
        """Isolation sums at the relative bound of TAU_ISO_REL 128, and of 255 on the second tau."""
        self.track(200, 1600, 0)
        for number, pt in enumerate((90, 70, 40)):
            self.track(pt, 1600 - 100, 60 * number - 60)
        self.track(128, 1600, 1200)
        for number, pt in enumerate((100, 100, 55)):
            self.track(pt, 1600 + 100, 1140 + 60 * number)

    def three_and_four(self):
        """Three prongs on the first tau and four on the second, with photons."""
        self.track(500, 1600, 0)
        self.track(40, 1620, 15)
        self.track(35, 1585, -20)
        self.photon(30, 1610, -25)
        self.track(450, 1650, 1500)
        for offset in ((20, 0), (-20, 10), (0, -30)):
            self.track(30, 1650 + offset[0], 1500 + offset[1])

    def past_seven(self):
        """Nine prongs on one tau, so the count saturates at 7, and two on the other."""
        self.track(600, 1600, 0)
        for number in range(8):
            self.track(10 + number, 1600 + 5 * (number - 4), 30 - 8 * number)
        self.track(300, 1600, 2000)
        self.track(12, 1630, 2010)

    def overflow(self):
        """Saturated prongs and photons, so the pT and the photon pT pass 65535."""
        for deta, dphi in ((0, 0), (10, 0), (20, 0), (0, 10), (10, 10)):
            self.track(SATURATED, 1600 + deta, dphi)
        for deta, dphi in ((30, -10), (-10, 25), (25, 25), (-20, -20), (15, -25)):
            self.cluster(SATURATED, 1600 + deta, dphi, 1)
        self.track(250, 1650, 2000)
        self.cluster(SATURATED, 1660, 2010, 1)

    def no_seed(self):
        """Soft tracks, an electron, photons and a pile-up track, but no tau seed."""
        self.track(ISO_TAU_PT - 1, 1600, 0)
        self.track(300, 1650, 800, em=1)
        self.photon(200, 1620, 20)
        self.pileup(500, 1550, 1600)
        self.track(20, 1570, 1620)

    def one_seed(self):
        """A seed exactly at ISO_TAU_PT with a photon below TAU_PI0_PT."""
        self.track(ISO_TAU_PT, 1600, 0)
        self.photon(5, 1620, 20)
        self.track(ISO_TAU_PT - 1, 1650, 1800)

    def shared(self):
        """Two seeds 30 counts apart, whose cones share a prong and a photon."""
        self.track(350, 1600, 0)
        self.track(340, 1600, 30)
        self.track(25, 1610, 15)
        self.photon(20, 1590, 15)
        self.track(22, 1600, -45)


class TauSeam(TauSites):
    """One event of tau_seam, with seeds and members on both sides of phi 0."""

    def __init__(self, rng, number):
        super().__init__(rng, phi_base=0)
        self.number = number

    def event(self):
        if self.number % 2 == 0:
            phi = 4095 - int(self.rng.integers(0, 20))
            self.track(400, 1600, phi)
            self.track(30, 1610, phi + 25)
            self.photon(20, 1590, phi + 40)
            self.track(25, 1600, phi + 60)
        else:
            phi = int(self.rng.integers(0, 20))
            self.track(350, 1650, phi)
            self.track(28, 1640, phi - 30)
            self.photon(18, 1660, phi - 45)
            self.hadron(22, 1650, phi - 20)
        self.track(200, 1700, 2048 + int(self.rng.integers(-30, 31)))
        return self.check()


class TauSwitch(TauSites):
    """One event of tau_switch: the tau of pT 400 and isolation sum 100, and random taus."""

    def __init__(self, rng, number):
        super().__init__(rng)
        self.number = number

    def event(self):
        self.track(400, 1600, 0)
        self.track(100, 1700, 0)
        for site in range(int(self.rng.integers(0, 3))):
            phi = 1000 + 900 * site
            self.track(int(self.rng.integers(60, 500)), 1600, phi)
            for _ in range(int(self.rng.integers(0, 4))):
                self.track(int(self.rng.integers(5, 60)), 1600 + int(self.rng.integers(-40, 41)),
                           phi + int(self.rng.integers(-40, 41)))
            for _ in range(int(self.rng.integers(0, 3))):
                self.photon(int(self.rng.integers(5, 60)), 1620 + int(self.rng.integers(-20, 21)),
                            phi + int(self.rng.integers(-60, 61)))
        return self.check()


class TauRandom(Generator):
    """Random taus over a light event, with the settings of the other tests."""

    def tau(self):
        caps = self.caps
        links = self.event([int(self.rng.integers(0, cap // 3 + 1)) for cap in caps[:5]]
                           + [caps[5]])
        vertex = (links[5][0] >> 38) & 0x3FF if links[5] else 0
        vertex = vertex - 0x400 if vertex & 0x200 else vertex
        extra = [[] for _ in range(5)]

        def track(pt, eta, phi, z0=None):
            z0 = vertex + int(self.rng.integers(-10, 11)) if z0 is None else z0
            extra[int(self.rng.integers(0, 2))].append(
                pack(pt, np.clip(eta, -1750, 1750), phi % 4096, np.clip(z0, -400, 400),
                     int(self.rng.integers(0, 2)), 7))

        def cluster(pt, eta, phi, em):
            extra[2 + int(self.rng.integers(0, 2))].append(
                pack(max(pt, 4), np.clip(eta, -1850, 1850), phi % 4096, 0, 0, 7, em))

        # Seeds with prongs, photons and other objects around them. Photons keep more than 32
        # counts from the seed, so the seed links to none of them and stays a tau seed.
        for _ in range(int(self.rng.integers(1, 5))):
            eta = int(self.rng.integers(-1600, 1600))
            phi = int(self.rng.integers(0, 4096))
            roll = self.rng.random()
            track(SATURATED if roll < 0.05 else int(self.rng.integers(60, 900)), eta, phi)
            for _ in range(int(self.rng.choice([0, 1, 2, 2, 3, 4, 6, 9]))):
                track(int(self.rng.integers(3, 120)), eta + int(self.rng.integers(-60, 61)),
                      phi + int(self.rng.integers(-60, 61)))
            for _ in range(int(self.rng.integers(0, 4))):
                side = int(self.rng.choice([-1, 1]))
                cluster(int(self.rng.integers(4, 300)), eta + side * int(self.rng.integers(33, 80)),
                        phi + int(self.rng.integers(-80, 81)), int(self.rng.random() < 0.7))
            for _ in range(int(self.rng.integers(0, 3))):
                kind = self.rng.random()
                near_eta = eta + int(self.rng.integers(-120, 121))
                near_phi = phi + int(self.rng.integers(-120, 121))
                if kind < 0.4:
                    track(int(self.rng.integers(5, 200)), near_eta, near_phi, z0=vertex + 250)
                elif kind < 0.7:
                    extra[4].append(pack(int(self.rng.integers(10, 200)),
                                         np.clip(near_eta, -1650, 1650), near_phi % 4096, 0, 0, 7))
                else:
                    cluster(int(self.rng.integers(4, 200)), near_eta, near_phi, 0)

        # The taus go first, so the caps cut the light event rather than them
        return [(extra[link] + links[link])[:caps[link]] for link in range(5)] + [links[5]]


# File name: seed and events
MODES = {
    "tau": (31, 60),
    "tau_edges": (32, 36),
    "tau_seam": (33, 24),
    "tau_switch": (34, 24),
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=str(pathlib.Path(__file__).parent / "cases"))
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    for name, (seed, count) in MODES.items():
        rng = np.random.default_rng(seed)
        if name == "tau":
            generator = TauRandom(seed, link_caps("YmCfgFull"))
            events = [generator.tau() for _ in range(count)]
        else:
            kind = {"tau_edges": TauEdges, "tau_seam": TauSeam, "tau_switch": TauSwitch}[name]
            events = [kind(rng, number).event() for number in range(count)]
        write(out / f"{name}.txt", name, seed, events, "dv/top/gen_tau_events.py")
        print(f"gen_tau_events: {name}.txt with {count} events (seed {seed})")


if __name__ == "__main__":
    main()
