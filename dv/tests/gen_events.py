#!/usr/bin/env python3
"""Top-level test events"""

import argparse
import pathlib
import re

import numpy as np

PACKAGE = pathlib.Path(__file__).resolve().parents[2] / "rtl" / "ym_pkg.sv"
SATURATED = 0x3FFF


def link_caps(config):
    """Objects per frame of links 0 to 5, as the package sets them for a configuration."""
    text = PACKAGE.read_text()
    body = re.search(rf"localparam ym_cfg_t {config} = '\{{(.*?)\}};", text, re.S)
    vertex = re.search(r"localparam int unsigned VtxLinkCap = (\d+);", text)
    if body is None or vertex is None:
        raise SystemExit(f"gen_events: no {config} or VtxLinkCap in {PACKAGE}")
    fields = dict(re.findall(r"(\w+):\s*(\d+)", body.group(1)))
    track, cluster, muon = (int(fields[f"{name}_link_cap"]) for name in ("trk", "clu", "mu"))
    return [track, track, cluster, cluster, muon, int(vertex.group(1))]


def pack(pt, eta, phi, z0=0, charge=0, quality=0, em=0):
    word = int(pt) & 0x3FFF
    word |= (int(eta) & 0xFFF) << 14
    word |= (int(phi) & 0xFFF) << 26
    word |= (int(z0) & 0x3FF) << 38
    word |= (int(charge) & 1) << 48
    word |= (int(quality) & 7) << 49
    word |= (int(em) & 1) << 52
    return word


def z0_of(word):
    value = (word >> 38) & 0x3FF
    return value - 0x400 if value & 0x200 else value


def mark_em(events, seed):
    """Set the em bit of about a third of the clusters.

    The bits come from a generator of their own, so every other field of the
    case files stays as it was before clusters carried the bit.
    """
    rng = np.random.default_rng(seed + EM_SEED_OFFSET)
    for links in events:
        for link in (2, 3):
            links[link] = [word | EM_BIT if rng.random() < EM_SHARE else word
                           for word in links[link]]


class Generator:
    def __init__(self, seed, caps):
        self.rng = np.random.default_rng(seed)
        self.caps = caps

    def pt(self, mean, size):
        values = self.rng.exponential(mean, size).astype(int) + 1
        return np.minimum(values, SATURATED - 1)

    def axes(self, count):
        eta = self.rng.integers(-1600, 1600, count)
        phi = self.rng.integers(0, 4096, count)
        return eta, phi

    def around(self, axes, size, spread):
        eta_axis, phi_axis = axes
        pick = self.rng.integers(0, len(eta_axis), size)
        eta = eta_axis[pick] + self.rng.normal(0, spread, size).astype(int)
        phi = phi_axis[pick] + self.rng.normal(0, spread, size).astype(int)
        eta = np.clip(eta, -2048, 2047)
        return eta, phi % 4096

    def event(self, counts, tight=False):
        """Objects of one event as six lists of words.

        With tight set, about 3% of the objects fail a cut of the tests, so
        that the collection caps are filled in every event.
        """
        fail = 0.03 if tight else 0.2
        axes = self.axes(int(self.rng.integers(3, 9)))
        vertex_z0 = int(self.rng.integers(-300, 300))
        links = []
        for link, count in enumerate(counts):
            if link == 5:
                links.append([pack(0, 0, 0, vertex_z0, 0, int(self.rng.integers(0, 8)))][:count])
                continue
            spread = 12 if link < 4 else 8
            eta, phi = self.around(axes, count, spread)
            loose = self.rng.random(count) < fail
            eta = np.where(loose, self.rng.integers(-2048, 2048, count), eta)
            phi = np.where(loose, self.rng.integers(0, 4096, count), phi)
            if link < 2:
                pt = self.pt(30, count) + (4 if tight else 0)
                pileup = self.rng.random(count) < (fail if tight else 0.4)
                z0 = np.where(pileup, self.rng.integers(-512, 512, count),
                              vertex_z0 + self.rng.normal(0, 15, count).astype(int))
                z0 = np.clip(z0, -512, 511)
                charge = self.rng.integers(0, 2, count)
            elif link < 4:
                pt = self.pt(50, count)
                z0 = np.zeros(count, int)
                charge = np.zeros(count, int)
            else:
                pt = self.pt(60, count) + (8 if tight else 0)
                z0 = np.zeros(count, int)
                charge = np.zeros(count, int)
            quality = self.rng.integers(0, 8, count)
            if tight:
                quality = np.where(self.rng.random(count) < fail, 0, self.rng.integers(1, 8, count))
            words = [pack(*fields) for fields in zip(pt, eta, phi, z0, charge, quality)]
            links.append(words)
        return links

    def full(self):
        return self.event(self.caps, tight=True)

    def random(self):
        counts = []
        for cap in self.caps:
            roll = self.rng.random()
            if roll < 0.1:
                counts.append(0)
            elif roll < 0.25:
                counts.append(cap)
            else:
                counts.append(int(self.rng.integers(0, cap + 1)))
        return self.event(counts)

    def saturated(self, number):
        # Every object saturated in even events, about a third in odd ones
        links = self.random()
        share = 1.0 if number % 2 == 0 else 0.3
        for link in range(5):
            for index, word in enumerate(links[link]):
                if self.rng.random() < share:
                    links[link][index] = (word & ~0x3FFF) | SATURATED
        return links

    def seam(self, number):
        """Objects across the phi seam and at the rotation quadrant boundaries."""
        boundaries = [0, 511, 512, 513, 1023, 1024, 1535, 1536, 2047, 2048, 2559, 2560,
                      3071, 3072, 3583, 3584, 3585, 4095]
        base = boundaries[number % len(boundaries)]
        vertex_z0 = 0
        links = [[], [], [], [], [], [pack(0, 0, 0, vertex_z0, 0, 3)]]
        for link in range(5):
            count = int(self.rng.integers(4, 12)) if link < 4 else 4
            for index in range(count):
                offset = int(self.rng.integers(-20, 21))
                phi = (base + offset) % 4096 if index else base
                eta = int(self.rng.integers(-30, 31))
                pt = int(self.rng.choice([1, 3, 100, 4000, 16382]))
                if link < 2:
                    words = pack(pt, eta, phi, int(self.rng.integers(-20, 21)),
                                 int(self.rng.integers(0, 2)), 7)
                else:
                    words = pack(pt, eta, phi, 0, 0, 7)
                links[link].append(words)
        # A pair exactly across the seam on tracks and clusters
        links[0].append(pack(200, 5, 4094, 0, 0, 7))
        links[2].append(pack(300, 7, 2, 0, 0, 7))
        return links


    def jets(self):
        """A full event of many narrow jets, each with a hard core and soft members."""
        counts = self.caps if self.rng.random() < 0.8 else [
            int(self.rng.integers(cap // 2, cap + 1)) for cap in self.caps]
        count = int(self.rng.integers(6, 15))
        eta_axis = self.rng.integers(-1500, 1500, count)
        phi_axis = self.rng.integers(0, 4096, count)
        vertex_z0 = int(self.rng.integers(-300, 300))
        links = []
        for link, size in enumerate(counts):
            if link == 5:
                links.append([pack(0, 0, 0, vertex_z0, 0, 5)][:size])
                continue
            pick = self.rng.integers(0, count, size)
            eta = eta_axis[pick] + self.rng.normal(0, 70, size).astype(int)
            phi = phi_axis[pick] + self.rng.normal(0, 70, size).astype(int)
            stray = self.rng.random(size) < 0.15
            eta = np.where(stray, self.rng.integers(-1700, 1700, size), eta)
            phi = np.where(stray, self.rng.integers(0, 4096, size), phi)
            pt = self.pt(25, size)

            # Give most axes a hard object on each link, the seed of its jet
            for axis in range(count):
                members = np.flatnonzero((pick == axis) & ~stray)
                if members.size and self.rng.random() < 0.7:
                    pt[members[0]] = int(self.rng.integers(80, 3000))
            z0 = np.zeros(size, int)
            charge = np.zeros(size, int)
            if link < 2:
                pileup = self.rng.random(size) < 0.15
                z0 = np.where(pileup, self.rng.integers(-400, 400, size),
                              vertex_z0 + self.rng.normal(0, 12, size).astype(int))
                z0 = np.clip(z0, -512, 511)
                charge = self.rng.integers(0, 2, size)
            quality = np.where(self.rng.random(size) < 0.03, 0, self.rng.integers(2, 8, size))
            links.append([pack(*fields) for fields in
                          zip(pt, np.clip(eta, -1700, 1700), phi % 4096, z0, charge, quality)])
        return links

    def jets_seam(self, number):
        """Jets whose cones cross the phi seam, seeded on either side of it."""
        vertex_z0 = int(self.rng.integers(-100, 100))
        side = 1 if number % 2 else -1
        seed_phi = (int(self.rng.integers(0, 50)) if side > 0 else
                    4095 - int(self.rng.integers(0, 50)))
        seed_eta = int(self.rng.integers(-1000, 1000))
        links = [[] for _ in range(5)] + [[pack(0, 0, 0, vertex_z0, 0, 5)]]

        def track(pt, eta, phi):
            z0 = vertex_z0 + int(self.rng.integers(-10, 11))
            links[int(self.rng.integers(0, 2))].append(
                pack(pt, eta, phi % 4096, z0, int(self.rng.integers(0, 2)), 6))

        # Seed, soft members spread across the seam, and objects at phi 0 and 4095
        track(int(self.rng.integers(400, 2000)), seed_eta, seed_phi)
        for _ in range(int(self.rng.integers(10, 24))):
            track(int(self.rng.integers(1, 19)), seed_eta + int(self.rng.integers(-150, 151)),
                  seed_phi + int(self.rng.integers(-220, 221)))
        track(12, seed_eta + 3, 0)
        track(13, seed_eta - 3, 4095)

        # Members at the cone edge across the seam: dphi 255 joins, dphi 256 stays out
        track(9, seed_eta, seed_phi - 255 * side)
        track(8, seed_eta, seed_phi - 256 * side)
        track(7, seed_eta + 180, seed_phi - 181 * side)

        # A second jet seeded on the other side of the seam
        other_phi = seed_phi - side * int(self.rng.integers(260, 420))
        other_eta = seed_eta + int(self.rng.integers(-100, 101))
        track(int(self.rng.integers(100, 390)), other_eta, other_phi)
        for _ in range(int(self.rng.integers(3, 9))):
            track(int(self.rng.integers(1, 19)), other_eta + int(self.rng.integers(-120, 121)),
                  other_phi + int(self.rng.integers(-200, 201)))

        # Clusters and muons near the seam
        for link in (2, 3):
            for _ in range(int(self.rng.integers(4, 12))):
                eta = seed_eta + int(self.rng.integers(-200, 201))
                phi = seed_phi + int(self.rng.integers(-250, 251))
                links[link].append(pack(int(self.rng.integers(4, 400)), eta, phi % 4096, 0, 0, 4))
        for _ in range(int(self.rng.integers(1, 5))):
            eta = seed_eta + int(self.rng.integers(-200, 201))
            phi = seed_phi + int(self.rng.integers(-250, 251))
            links[4].append(pack(int(self.rng.integers(10, 600)), eta, phi % 4096, 0, 0, 6))
        for link in range(2):
            links[link] = links[link][:self.caps[link]]
        return links

    def jets_saturated(self):
        """Every object at the saturated code, bunched so that jets take many members."""
        counts = self.caps if self.rng.random() < 0.5 else [
            int(self.rng.integers(1, cap + 1)) for cap in self.caps]
        count = int(self.rng.integers(2, 6))
        eta_axis = self.rng.integers(-1400, 1400, count)
        phi_axis = self.rng.integers(0, 4096, count)
        vertex_z0 = int(self.rng.integers(-200, 200))
        links = []
        for link, size in enumerate(counts):
            if link == 5:
                links.append([pack(0, 0, 0, vertex_z0, 0, 5)][:size])
                continue
            pick = self.rng.integers(0, count, size)
            eta = np.clip(eta_axis[pick] + self.rng.normal(0, 60, size).astype(int), -1650, 1650)
            phi = (phi_axis[pick] + self.rng.normal(0, 60, size).astype(int)) % 4096
            z0 = np.zeros(size, int)
            if link < 2:
                pileup = self.rng.random(size) < 0.1
                z0 = np.where(pileup, 300, vertex_z0 + self.rng.integers(-20, 21, size))
            words = [pack(SATURATED, e, p, z, 0, 7) for e, p, z in zip(eta, phi, z0)]
            links.append(words)
        return links

    def jets_ties(self, number):
        """Seed, jet and cone ties at candidate level, for the settings of jets_ties."""
        return JetTies(self.rng, number).event()

    def ht_edges(self, number):
        """Isolated track jets at the HT thresholds of ht_mht_edges."""
        links = [[] for _ in range(5)] + [[pack(0, 0, 0, HT_VERTEX_Z0, 0, 7)]]
        phi_base = int(self.rng.integers(0, 4096))

        def track(pt, eta, site, dphi=0):
            phi = (phi_base + HT_SITE_PHI * site + dphi) % 4096
            z0 = HT_VERTEX_Z0 + int(self.rng.integers(-8, 9))
            links[int(self.rng.integers(0, 2))].append(
                pack(pt, eta, phi, z0, int(self.rng.integers(0, 2)), 7))

        def any_eta():
            return int(self.rng.integers(-HT_EDGE_ETA + 50, HT_EDGE_ETA - 50))

        def hard():
            return int(self.rng.integers(HT_EDGE_PT + 50, 2000))

        # Exact pT at the threshold, from one track or from a seed and a member
        if number % 2:
            track(HT_EDGE_PT, any_eta(), 0)
        else:
            eta = any_eta()
            track(HT_EDGE_PT - 12, eta, 0)
            track(12, eta + 20, 0, 30)
        track(HT_EDGE_PT - 1, any_eta(), 1)

        # Seed |eta| at the bound and one past it, on both signs
        track(hard(), HT_EDGE_ETA, 2)
        track(hard(), -HT_EDGE_ETA, 3)
        track(hard(), HT_EDGE_ETA + 1, 4)
        track(hard(), -HT_EDGE_ETA - 1, 5)

        # A seed at eta 0 just above the threshold, and a jet of random pT and eta
        track(HT_EDGE_PT + 1, 0, 6)
        track(int(self.rng.integers(20, 900)), int(self.rng.integers(-1400, 1400)), 7)
        return links

    def split_tracks(self, links, tracks):
        """Deal (pt, eta, phi, z0) tracks over both track links, up to their caps."""
        for pt, eta, phi, z0 in tracks:
            link = int(self.rng.integers(0, 2))
            if len(links[link]) >= self.caps[link]:
                link = 1 - link
            if len(links[link]) < self.caps[link]:
                links[link].append(pack(pt, eta, phi % 4096, z0, int(self.rng.integers(0, 2)), 7))

    def claimed_muons(self, links, count, dz_choices, z0_of):
        """Isolated muons, each with a track close enough to claim it."""
        tracks = []
        phi_base = int(self.rng.integers(0, 4096))
        for index in range(count):
            eta = int(self.rng.integers(-1200, 1201))
            phi = (phi_base + 500 * index) % 4096
            links[4].append(pack(int(self.rng.integers(20, 400)), eta, phi, 0, 0, 7))
            dz = dz_choices[index % len(dz_choices)]
            tracks.append((int(self.rng.integers(10, 600)), eta + int(self.rng.integers(-8, 9)),
                           phi + int(self.rng.integers(-8, 9)), z0_of(index, dz)))
        return tracks

    def clusters(self, links, count):
        for link in (2, 3):
            eta = self.rng.integers(-1600, 1600, count)
            phi = self.rng.integers(0, 4096, count)
            pt = self.pt(50, count) + 4
            links[link].extend(pack(*fields, 0, 0, 7) for fields in zip(pt, eta, phi))

    def trkmet_pileup(self, number):
        """Mostly pile-up tracks, tracks at the vertex window edge and tracks that claim muons."""
        vertex_z0 = int(self.rng.integers(-250, 251))
        links = [[] for _ in range(5)] + [[pack(0, 0, 0, vertex_z0, 0, 7)]]

        def far():
            return int(self.rng.choice([-1, 1]) * self.rng.integers(TRK_PV_DZ + 2, 150))

        # Claiming tracks off the vertex, at both edges and on it
        edges = [far(), TRK_PV_DZ, -TRK_PV_DZ - 1, far(), -TRK_PV_DZ, TRK_PV_DZ + 1, 0]
        shift = number % len(edges)
        tracks = self.claimed_muons(links, int(self.rng.integers(4, 9)),
                                    edges[shift:] + edges[:shift],
                                    lambda index, dz: vertex_z0 + dz)

        # Free tracks at the edges, then pile-up, then a few on the vertex
        for dz in (TRK_PV_DZ, -TRK_PV_DZ, TRK_PV_DZ + 1, -TRK_PV_DZ - 1, 0):
            tracks.append((int(self.rng.integers(10, 500)), int(self.rng.integers(-1600, 1600)),
                           int(self.rng.integers(0, 4096)), vertex_z0 + dz))
        for _ in range(int(self.rng.integers(20, 28))):
            tracks.append((int(self.pt(40, 1)[0]) + 4, int(self.rng.integers(-1600, 1600)),
                           int(self.rng.integers(0, 4096)), vertex_z0 + far()))
        for _ in range(int(self.rng.integers(3, 9))):
            tracks.append((int(self.pt(30, 1)[0]) + 4, int(self.rng.integers(-1600, 1600)),
                           int(self.rng.integers(0, 4096)),
                           vertex_z0 + int(self.rng.integers(-TRK_PV_DZ + 1, TRK_PV_DZ))))
        order = self.rng.permutation(len(tracks))
        self.split_tracks(links, [tracks[index] for index in order])
        self.clusters(links, int(self.rng.integers(4, 16)))
        return links

    def trkmet_no_vertex(self, number):
        """Tracks at and around the window edges of every DEFAULT_Z0 of trkmet_no_vertex."""
        vertex_z0 = int(self.rng.integers(-300, 301))
        links = [[] for _ in range(5)] + [[pack(0, 0, 0, vertex_z0, 0, 7)]]
        dz_choices = [TRK_PV_DZ, -TRK_PV_DZ - 1, 0, TRK_PV_DZ + 1]
        tracks = self.claimed_muons(
            links, 3, dz_choices,
            lambda index, dz: NO_VERTEX_Z0[(number + index) % len(NO_VERTEX_Z0)] + dz)
        for default in NO_VERTEX_Z0:
            for dz in (TRK_PV_DZ, -TRK_PV_DZ, TRK_PV_DZ + 1, -TRK_PV_DZ - 1, 0):
                tracks.append((int(self.rng.integers(10, 400)),
                               int(self.rng.integers(-1600, 1600)),
                               int(self.rng.integers(0, 4096)), default + dz))
        for _ in range(int(self.rng.integers(6, 12))):
            tracks.append((int(self.pt(40, 1)[0]) + 4, int(self.rng.integers(-1600, 1600)),
                           int(self.rng.integers(0, 4096)), int(self.rng.integers(-400, 401))))
        order = self.rng.permutation(len(tracks))
        self.split_tracks(links, [tracks[index] for index in order])
        self.clusters(links, int(self.rng.integers(4, 12)))
        return links


    def topn_ties(self, number):
        """Equal weighted pT across the two lanes of a beat and across beats."""
        return TopnTies(self.rng, number).event()

    def topn_few(self, number):
        """Events with no candidate up to a few more than the top-N list holds."""
        total = TOPN_FEW_COUNTS[number % len(TOPN_FEW_COUNTS)]
        counts = [0] * 5 + [1]
        for _ in range(total):
            link = int(self.rng.integers(0, 5))
            while counts[link] >= self.caps[link]:
                link = (link + 1) % 5
            counts[link] += 1
        links = self.event(counts)

        # Tracks on the vertex and every object past the cuts, so each object is a candidate
        vertex_z0 = z0_of(links[5][0])
        for link in range(5):
            words = []
            for word in links[link]:
                word = (word & ~(0x3FF << 38) & ~(7 << 49)) | (7 << 49)
                if link < 2:
                    word |= (vertex_z0 & 0x3FF) << 38
                eta = (word >> 14) & 0xFFF
                if eta & 0x800:
                    eta -= 0x1000
                if abs(eta) > 1500:
                    word = (word & ~(0xFFF << 14)) | ((int(eta // 2) & 0xFFF) << 14)
                words.append(word | 40)
            links[link] = words
        return links

    def iso(self):
        """Electron, photon and tau seeds with activity around them, over a light event.

        Each electron is a track on the vertex with an em cluster of about its
        pT on top of it, so the track links to it. Photons sit at |eta| 1000
        or above, where the weight table gives clusters a weight above zero.
        One event in eight has a bunch of saturated tracks for a sum past
        65535.
        """
        links = self.event([int(self.rng.integers(0, cap // 2 + 1)) for cap in self.caps[:5]]
                           + [self.caps[5]])
        vertex_z0 = z0_of(links[5][0]) if links[5] else 0
        extra = [[] for _ in range(5)]

        def site(eta_low=-1300, eta_high=1300):
            return int(self.rng.integers(eta_low, eta_high)), int(self.rng.integers(0, 4096))

        def track(pt, eta, phi):
            z0 = vertex_z0 + int(self.rng.integers(-10, 11))
            extra[int(self.rng.integers(0, 2))].append(
                pack(pt, np.clip(eta, -1700, 1700), phi % 4096, z0, int(self.rng.integers(0, 2)),
                     7))

        def cluster(pt, eta, phi, em):
            extra[2 + int(self.rng.integers(0, 2))].append(
                pack(max(pt, 4), np.clip(eta, -1850, 1850), phi % 4096, 0, 0, 7, em))

        def neighbours(eta, phi):
            for _ in range(int(self.rng.integers(2, 9))):
                near_eta = eta + int(self.rng.integers(-200, 201))
                near_phi = phi + int(self.rng.integers(-200, 201))
                roll = self.rng.random()
                if roll < 0.5:
                    track(int(self.rng.integers(1, 80)), near_eta, near_phi)
                elif roll < 0.85:
                    cluster(int(self.rng.integers(4, 200)), near_eta, near_phi,
                            int(self.rng.random() < EM_SHARE))
                else:
                    extra[4].append(pack(int(self.rng.integers(10, 200)),
                                         np.clip(near_eta, -1650, 1650), near_phi % 4096, 0, 0, 7))

        for _ in range(int(self.rng.integers(0, 6))):
            eta, phi = site()
            pt = int(self.rng.integers(20, 600))
            track(pt, eta, phi)
            cluster(pt + int(self.rng.integers(-10, 150)), eta + int(self.rng.integers(-4, 5)),
                    phi + int(self.rng.integers(-4, 5)), 1)
            neighbours(eta, phi)
        for _ in range(int(self.rng.integers(0, 6))):
            eta, phi = site(1000, 1800)
            cluster(int(self.rng.integers(30, 800)), eta * int(self.rng.choice([-1, 1])), phi, 1)
            neighbours(eta, phi)
        for _ in range(int(self.rng.integers(0, 5))):
            eta, phi = site()
            track(int(self.rng.integers(40, 900)), eta, phi)
            neighbours(eta, phi)
        if self.rng.random() < 0.125:
            eta, phi = site()
            for _ in range(int(self.rng.integers(5, 8))):
                track(SATURATED, eta + int(self.rng.integers(-30, 31)),
                      phi + int(self.rng.integers(-30, 31)))

        # The seeds go first, so the caps cut the light event rather than them
        return [(extra[link] + links[link])[:self.caps[link]] for link in range(5)] + [links[5]]

    def taus(self, number):
        """Tau seeds with prongs, photons and other candidates in and around the signal cone.

        Sites sit at |eta| 1000 to 1500, where clusters have a weight above
        zero. Prongs stay within 8 counts of the seed in each axis and the
        clusters and unclaimed muons 44 to 62 counts from it, so no track links
        to a cluster or claims such a muon. Every fourth event places a second
        seed 30 to 50 counts from the first, so the two taus share members.
        """
        links = self.event([int(self.rng.integers(0, cap // 3 + 1)) for cap in self.caps[:5]]
                           + [self.caps[5]])
        vertex_z0 = z0_of(links[5][0]) if links[5] else 0
        extra = [[] for _ in range(5)]

        def track(pt, eta, phi, z0=None):
            if z0 is None:
                z0 = vertex_z0 + int(self.rng.integers(-10, 11))
            extra[int(self.rng.integers(0, 2))].append(
                pack(pt, eta, phi % 4096, int(np.clip(z0, -512, 511)),
                     int(self.rng.integers(0, 2)), 7))

        def cluster(pt, eta, phi, em):
            extra[2 + int(self.rng.integers(0, 2))].append(pack(pt, eta, phi % 4096, 0, 0, 7, em))

        def muon(pt, eta, phi):
            extra[4].append(pack(pt, eta, phi % 4096, 0, 0, 7))

        def ring(eta, phi, low=44, high=62):
            radius = self.rng.uniform(low, high)
            angle = self.rng.uniform(0, 2 * np.pi)
            return (eta + int(round(radius * np.cos(angle))),
                    phi + int(round(radius * np.sin(angle))))

        def site(eta, phi, hard):
            # Pick the prong count, three and one most often
            prongs = int(self.rng.choice([1, 1, 1, 3, 3, 2, 4, 5, 8]))
            track(int(self.rng.integers(60, 900)) if not hard else SATURATED, eta, phi)
            for _ in range(prongs - 1):
                pt = SATURATED if hard else int(self.rng.integers(1, 100))
                track(pt, eta + int(self.rng.integers(-8, 9)), phi + int(self.rng.integers(-8, 9)))

            # Add photons and neutral hadrons, sometimes past the signal cone
            for _ in range(int(self.rng.integers(0, 4))):
                far = self.rng.random() < 0.25
                near_eta, near_phi = ring(eta, phi, 66, 90) if far else ring(eta, phi)
                cluster(int(self.rng.integers(4, 120)), near_eta, near_phi,
                        int(self.rng.random() < 0.6))

            # Add an unclaimed muon, a pile-up track and a muon that a prong claims
            if self.rng.random() < 0.3:
                muon(int(self.rng.integers(10, 200)), *ring(eta, phi))
            if self.rng.random() < 0.3:
                track(int(self.rng.integers(5, 300)), eta + int(self.rng.integers(-20, 21)),
                      phi + int(self.rng.integers(-20, 21)), vertex_z0 + 300)
            if self.rng.random() < 0.15:
                near_eta, near_phi = ring(eta, phi, 20, 30)
                track(int(self.rng.integers(10, 59)), near_eta, near_phi)
                muon(int(self.rng.integers(10, 200)), near_eta + 2, near_phi - 2)

        for _ in range(int(self.rng.integers(1, 4))):
            eta = int(self.rng.integers(1000, 1500)) * int(self.rng.choice([-1, 1]))
            phi = int(self.rng.integers(0, 4096))
            site(eta, phi, number % 16 == 5)
            if number % 4 == 0:
                other_eta, other_phi = ring(eta, phi, 30, 50)
                site(other_eta, other_phi, False)

        # The sites go first, so the caps cut the light event rather than them
        return [(extra[link] + links[link])[:self.caps[link]] for link in range(5)] + [links[5]]

    def iso_edges(self, number):
        """Isolation seeds and neighbours at the thresholds and bounds of iso_edges."""
        return IsoEdges(self.rng, number).event()

    def iso_seam(self, number):
        """Isolation seeds across the phi seam and at the eta limits."""
        return IsoSeam(self.rng, number).event()


# HT settings of bank variant 0 in ht_mht_edges, with sites far apart in phi so that each
# track jet stands alone in the default cone
HT_EDGE_PT = 300
HT_EDGE_ETA = 1000
HT_VERTEX_Z0 = 0
HT_SITE_PHI = 450

# PV_DZ of bank variant 0 in the trkmet tests, and DEFAULT_Z0 of each run of trkmet_no_vertex
TRK_PV_DZ = 40
NO_VERTEX_Z0 = [-7, 150, -250, 330]

# Em bit of the clusters
EM_BIT = 1 << 52
EM_SHARE = 1 / 3
EM_SEED_OFFSET = 1000

# Isolation settings of bank variant 0 in iso_edges, and the weight of a cluster at |eta| 1500
# or above with an empty pile-up sum under the weight table of bank variant 0
ISO_EDGE_E_PT = 100
ISO_EDGE_G_PT = 80
ISO_EDGE_TAU_PT = 150
ISO_EDGE_EG_CONE = 2500
ISO_EDGE_EG_INNER = 100
ISO_EDGE_TAU_CONE = 10000
ISO_EDGE_TAU_INNER = 400
ZONE3_WEIGHT = 111

# Banked settings of the jets_ties test (bank variant 0 of the testbench)
TIES_SEED_PT = 50
TIES_CONE_DR2 = 10001
TIES_VERTEX_Z0 = 0


# Candidates per event of topn_few
TOPN_FEW_COUNTS = (0, 1, 2, 3, 5, 8, 12, 15, 16, 17, 4, 0, 9, 14, 1, 6)


def neutral_raw_pt(weighted, weight):
    """Smallest raw cluster pT whose weighted pT is the given value."""
    for raw in range(1, SATURATED):
        if (raw * weight + 64) >> 7 == weighted:
            return raw
    raise ValueError(f"no raw pT gives {weighted} at weight {weight}")


class JetTies:
    """One event of the ties test.

    Tracks sit at |eta| 1100 or below with z0 at the vertex (weight 128),
    clusters at eta 1600 to 1700 (zone 3, weight 111 with an empty pile-up
    sum) and muons at eta 1300, so no track links to a cluster, adds to its
    pile-up sum or claims a muon, and every candidate's weighted pT is known.
    """

    ZONE3_WEIGHT = 111

    def __init__(self, rng, number):
        self.rng = rng
        self.number = number
        self.words = [[] for _ in range(5)] + [[pack(0, 0, 0, TIES_VERTEX_Z0, 0, 7)]]
        self.phi_base = int(rng.integers(0, 4096))

    def track(self, pt, eta, phi, link=None, z0=None):
        link = int(self.rng.integers(0, 2)) if link is None else link
        z0 = TIES_VERTEX_Z0 + int(self.rng.integers(-8, 9)) if z0 is None else z0
        self.words[link].append(pack(pt, eta, (self.phi_base + phi) % 4096, z0, 0, 7))

    def cluster(self, weighted, eta, phi):
        raw = neutral_raw_pt(weighted, self.ZONE3_WEIGHT)
        link = 2 + int(self.rng.integers(0, 2))
        self.words[link].append(pack(raw, eta, (self.phi_base + phi) % 4096, 0, 0, 7))

    def muon(self, pt, eta, phi):
        self.words[4].append(pack(pt, eta, (self.phi_base + phi) % 4096, 0, 0, 7))

    def event(self):
        [self.halves, self.cone_edges, self.many_seeds, self.threshold][self.number % 4]()
        return self.words

    def halves(self):
        """Seed ties across the two halves of a beat, and jets of equal pT."""
        self.track(900 + int(self.rng.integers(0, 50)), -1000, 0)

        # Neutral slot 1 against charged slot 2 at equal pT: the neutral seeds first
        tie = 220 + int(self.rng.integers(0, 60))
        self.cluster(tie, 1600, 600)
        self.track(tie, -300, 1200)

        # A later jet of higher pT, with a member at dR2 JET_CONE_DR2 - 1
        self.track(200, 500, 1800)
        self.track(150, 500, 1900)

        # Charged slot 8 against muon slot 81 at equal pT: the charged slot seeds first
        low = 100 + int(self.rng.integers(0, 40))
        self.track(low, -700, 2400)
        self.muon(low, 1300, 3000)

        # Equal jet pT, the first formed from a harder seed without members
        self.track(80, 900, 3500)
        self.track(60, 900, 3700)
        self.track(20, 900, 3760)

    def cone_edges(self):
        """Candidates at dR2 JET_CONE_DR2 - 1, which join, and at JET_CONE_DR2, which do not."""
        inside = [[(0, 100), (28, 96)], [(60, 80), (80, -60)], [(-96, -28), (-100, 0)]]
        outside = [[(1, 100)], [(65, -76), (-76, 65)], [(-100, -1)]]
        sites = [(-1000, 0), (-400, 700), (200, 1400)]
        for site, (eta, phi) in enumerate(sites):
            self.track(600 - 50 * site, eta, phi)
            for deta, dphi in inside[site]:
                self.track(20 + site, eta + deta, phi + dphi)
            for deta, dphi in outside[site]:
                self.track(30 + site, eta + deta, phi + dphi)

        # Equal seed pT on both track links: the lower key takes the lower slot
        self.track(350, -1000, 2800, link=1)
        self.track(350, 400, 2800, link=0)

        # Overlapping cones: the first jet keeps what it claimed
        self.track(500, 0, 3400)
        self.track(40, 0, 3490)
        self.track(300, 0, 3580)
        self.track(30, 0, 3650)

        # A cluster pair at the cone edge, in zone 3
        self.cluster(200, 1600, 2800)
        self.cluster(20, 1700, 2800)
        self.cluster(21, 1601, 2900)

    def many_seeds(self):
        """More than eight isolated seeds, so clustering stops at eight jets."""
        for site in range(12):
            eta = -1050 + 190 * site
            phi = 330 * site
            self.track(int(self.rng.integers(60, 600)), eta, phi)
            self.track(int(self.rng.integers(1, 40)), eta + 30, phi - 40)
        self.muon(int(self.rng.integers(60, 600)), 1300, 2000)
        self.cluster(int(self.rng.integers(60, 300)), 1600, 100)

    def threshold(self):
        """Seeds at JET_SEED_PT and just below it, and candidates of zero pT in a cone."""
        self.track(TIES_SEED_PT, -900, 0)
        self.track(TIES_SEED_PT - 1, -300, 600)
        self.track(TIES_SEED_PT - 1, 300, 1200)
        self.track(400, 900, 1800)

        # Pile-up tracks have weight 0: one inside that cone, and the hardest track of the event
        self.track(300, 900, 1850, z0=TIES_VERTEX_Z0 + 200)
        self.track(2000, 0, 2600, z0=TIES_VERTEX_Z0 - 300)

        # A candidate just below the threshold joins the cone of a harder seed
        self.track(100, -600, 3000)
        self.track(TIES_SEED_PT - 1, -600, 3060)

        # Three seeds at the threshold: cluster slot 1, a charged slot and muon slot 81
        self.cluster(TIES_SEED_PT, 1600, 3400)
        self.cluster(TIES_SEED_PT - 1, 1600, 3700)
        self.muon(TIES_SEED_PT, 1300, 2200)


class IsoSites:
    """Objects placed around isolation seeds, with the vertex at z0 0.

    Tracks sit on the vertex, so their weighted pT is their pT. Photons are em
    clusters at eta 1600 with no track within 256 counts, so their weight is
    ZONE3_WEIGHT and their weighted pT is known. Their neighbours are muons,
    which carry their own pT and neither add to a pile-up sum nor sit near a
    track that could claim them.
    """

    def __init__(self, rng, number, eta_cut=1700):
        self.rng = rng
        self.number = number
        self.eta_cut = eta_cut
        self.words = [[] for _ in range(5)] + [[pack(0, 0, 0, 0, 0, 7)]]
        self.phi_base = int(rng.integers(0, 4096))

    def track(self, pt, eta, phi):
        link = 0 if len(self.words[0]) <= len(self.words[1]) else 1
        z0 = int(self.rng.integers(-5, 6))
        self.words[link].append(pack(pt, eta, (self.phi_base + phi) % 4096, z0,
                                     int(self.rng.integers(0, 2)), 7))

    def cluster(self, pt, eta, phi, em):
        link = 2 if len(self.words[2]) <= len(self.words[3]) else 3
        self.words[link].append(pack(pt, eta, (self.phi_base + phi) % 4096, 0, 0, 7, em))

    def muon(self, pt, eta, phi):
        self.words[4].append(pack(pt, eta, (self.phi_base + phi) % 4096, 0, 0, 7))

    def electron(self, pt, eta, phi):
        # The cluster takes exactly the track's pT, so its residual is 0 and it adds nothing
        self.track(pt, eta, phi)
        self.cluster(pt, eta, phi, 1)

    def photon(self, weighted, eta, phi):
        self.cluster(neutral_raw_pt(weighted, ZONE3_WEIGHT), eta, phi, 1)

    def around(self, kind, eta, phi, offsets):
        """Neighbours at (deta, dphi) offsets, each of its own small pT."""
        for number, (deta, dphi) in enumerate(offsets):
            pt = 3 + 2 * number
            if kind == "muon":
                self.muon(pt + 10, eta + deta, phi + dphi)
            else:
                self.track(pt, eta + deta, phi + dphi)


class IsoEdges(IsoSites):
    """One event of iso_edges, for the settings ISO_EDGE_* of bank variant 0."""

    # Offsets at the inner bound (counted), below it, inside the cone and at the cone (left out)
    EG_OFFSETS = [(10, 0), (6, -8), (9, 4), (20, 20), (35, 35), (49, 9), (0, 50), (30, -40)]
    TAU_OFFSETS = [(20, 0), (12, -16), (19, 0), (70, 70), (99, 14), (100, 0), (60, 80)]
    PHOTON_OFFSETS = [(10, 0), (6, 8), (9, 4), (30, -30), (35, -35), (0, -50), (30, 40)]

    def event(self):
        [self.thresholds, self.bounds, self.quotas, self.no_seeds,
         self.overflow][self.number % 5]()
        return self.words

    def thresholds(self):
        """Seeds exactly at each threshold, and candidates one count below it."""
        self.electron(ISO_EDGE_E_PT, -900, 0)
        self.electron(ISO_EDGE_E_PT - 1, -300, 600)
        self.track(ISO_EDGE_TAU_PT, 300, 1200)
        self.track(ISO_EDGE_TAU_PT - 1, 900, 1800)
        self.photon(ISO_EDGE_G_PT, 1600, 2400)
        self.photon(ISO_EDGE_G_PT - 1, 1600, 3000)
        for eta, phi in ((-900, 0), (-300, 600), (300, 1200), (900, 1800)):
            self.track(7, eta + 20, phi + 20)
        for phi in (2400, 3000):
            self.muon(30, 1620, phi + 20)

    def bounds(self):
        """Neighbours at the inner and cone bounds of every kind."""
        self.electron(200, -800, 0)
        self.around("track", -800, 0, self.EG_OFFSETS)
        self.track(300, 200, 1400)
        self.around("track", 200, 1400, self.TAU_OFFSETS)
        self.photon(150, 1600, 2800)
        self.around("muon", 1600, 2800, self.PHOTON_OFFSETS)

    def quotas(self):
        """Five electrons, five photons and four taus, so every quota is passed."""
        for site in range(5):
            eta = -1100 + 200 * site
            self.electron(int(self.rng.integers(120, 400)), eta, 300 * site)
            self.track(int(self.rng.integers(1, 60)), eta + 15, 300 * site - 15)
        for site in range(4):
            eta = 100 + 250 * site
            self.track(int(self.rng.integers(200, 600)), eta, 1600 + 300 * site)
            self.track(int(self.rng.integers(1, 60)), eta - 40, 1600 + 300 * site + 30)
        for site in range(5):
            phi = 2900 + 220 * site
            self.photon(int(self.rng.integers(90, 300)), 1600, phi)
            self.muon(int(self.rng.integers(10, 60)), 1630, phi - 20)

    def no_seeds(self):
        """Soft tracks, em clusters below the photon threshold and muons, but no seed."""
        for site in range(6):
            eta = -1000 + 400 * site
            phi = 650 * site
            self.track(int(self.rng.integers(1, ISO_EDGE_E_PT)), eta, phi)
            self.cluster(int(self.rng.integers(4, 60)), eta + 2, phi - 2, 1)
            self.track(int(self.rng.integers(1, ISO_EDGE_E_PT)), eta + 30, phi + 30)
            self.cluster(int(self.rng.integers(4, 400)), eta - 40, phi + 40, 0)
        self.muon(int(self.rng.integers(10, 400)), 1650, 3500)

    def overflow(self):
        """Six saturated electrons and six saturated taus, each sum past 65535."""
        for deta, dphi in ((0, 0), (12, 0), (24, 0), (0, 12), (12, 12), (24, 12)):
            self.track(SATURATED, -600 + deta, 100 + dphi)
        self.cluster(SATURATED, -588, 106, 1)
        for deta, dphi in ((0, 0), (25, 0), (50, 0), (0, 25), (25, 25), (50, 25)):
            self.track(SATURATED, 400 + deta, 1900 + dphi)
        self.photon(200, 1600, 3300)
        self.around("muon", 1600, 3300, self.PHOTON_OFFSETS[:4])


class IsoSeam(IsoSites):
    """One event of iso_seam, for the reset isolation settings and |eta| cuts of 2047."""

    def __init__(self, rng, number):
        super().__init__(rng, number)
        self.phi_base = 0

    def event(self):
        [self.tau_seam, self.electron_seam, self.eta_limits, self.photon_seam][self.number % 4]()
        return self.words

    def tau_seam(self):
        """A tau just below phi 4096 with neighbours past the seam."""
        phi = 4095 - int(self.rng.integers(0, 11))
        eta = int(self.rng.integers(-1000, 1001))
        self.track(500, eta, phi)
        self.around("track", eta, phi, [(0, 64), (0, 255), (0, 256), (40, 60), (0, 63), (-30, 90)])

    def electron_seam(self):
        """An electron just above phi 0 with neighbours below the seam."""
        phi = int(self.rng.integers(0, 11))
        eta = int(self.rng.integers(-1000, 1001))
        self.electron(300, eta, phi)
        self.around("track", eta, phi, [(0, -8), (0, -192), (0, -191), (5, -20), (0, -7)])

    def eta_limits(self):
        """Taus at eta 2047 and -2047, objects at -2048 that the cut drops, and a photon at 2047."""
        phi = 4090
        self.track(400, 2047, phi)
        self.around("track", 2047, phi, [(-64, 0), (-255, 0), (-256, 0), (-40, 60), (-63, 0)])
        self.track(30, -2048, phi)
        self.track(31, -2047, phi)
        self.track(350, -2047, 2000)
        self.around("track", -2047, 2000, [(64, 0), (255, 0), (256, 0), (0, 64)])
        self.track(32, -2048, 2000)
        self.cluster(300, 2047, 1000, 1)
        self.around("muon", 2047, 1000, [(-8, 0), (-192, 0), (-100, 100), (-191, 0)])

    def photon_seam(self):
        """A photon at phi 4093 with muons and a cluster past the seam."""
        self.cluster(300, 1600, 4093, 1)
        self.around("muon", 1600, 4093, [(0, 8), (0, 192), (0, 100), (0, 191)])
        self.cluster(80, 1650, 4093 + 50, 0)


# Jets of jcal_edges: the seed etas at the eta bin edges and limits, the etas of the pT edge
# jets (eta bins 0, 1, 4, 6, 7, 9, 10 and 13), and the etas of eta bins 2 and 3 of the test's
# tables, which hold factors 0 and 1
JCAL_EDGE_ETA = (127, 128, -127, -128, 1919, 1920, 2047, -2047)
JCAL_PT_ETA = (60, -190, 600, -800, 1000, -1200, 1400, -1700)
JCAL_ZERO_ETA = 300
JCAL_ONE_ETA = 400
JCAL_SHIFTS = (5, 0)
JCAL_PT_BINS = 32


def jcal_edge_pts():
    """Exact jet pT at both sides of every pT bin edge for JET_CAL_SHIFT 5 and 0, and past the
    last bin."""
    values = set()
    for shift in JCAL_SHIFTS:
        for pt_bin in range(1, JCAL_PT_BINS):
            values.update({(pt_bin << shift) - 1, pt_bin << shift})
        values.update({JCAL_PT_BINS << shift, (JCAL_PT_BINS << shift) + 8})
    values.discard(0)
    return sorted(values)


class JcalEdges:
    """Events of jcal_edges, for the tables and shifts of its bank variants.

    Every jet is one to three tracks on the vertex, so its exact pT is the sum of their pT. The
    eight jets of an event lie 512 phi counts apart, twice the cone radius, so no track joins
    another jet. The first events hold the pT edges, eight jets each, then come the eta edges,
    jets that calibrate to pT 0 and tie, and jets at the edge of bin 1 for JET_CAL_SHIFT 15.
    """

    def __init__(self, rng):
        self.rng = rng
        self.words = None

    def track(self, pt, eta, phi):
        link = 0 if len(self.words[0]) <= len(self.words[1]) else 1
        self.words[link].append(pack(pt, eta, phi % 4096, int(self.rng.integers(-5, 6)), 0, 7))

    def jet(self, position, eta, pts):
        phi = 512 * position + 100
        for member, pt in enumerate(pts):
            self.track(pt, eta, phi + 40 * member)

    def events(self):
        plans = []
        edges = jcal_edge_pts()
        for first in range(0, len(edges), 8):
            plans.append([(JCAL_PT_ETA[index], [pt])
                          for index, pt in enumerate(edges[first:first + 8])])
        plans.append([(eta, [200 + 90 * index]) for index, eta in enumerate(JCAL_EDGE_ETA)])

        # Factor 0 in eta bin 2 and 1 in eta bin 3: three jets at pT 0 after calibration, one at 1
        plans.append([(JCAL_ZERO_ETA, [300]), (-JCAL_ZERO_ETA - 20, [200]), (JCAL_ONE_ETA, [150]),
                      (JCAL_PT_ETA[0], [500]), (JCAL_PT_ETA[2], [90]), (-JCAL_ONE_ETA, [700])])

        # 32767 and 32768 on both sides of the first bin edge of JET_CAL_SHIFT 15
        plans.append([(JCAL_PT_ETA[0], [SATURATED, SATURATED, 1]),
                      (JCAL_PT_ETA[1], [SATURATED, SATURATED, 2]),
                      (JCAL_PT_ETA[2], [SATURATED, SATURATED]), (JCAL_PT_ETA[3], [SATURATED]),
                      (JCAL_PT_ETA[6], [SATURATED] * 3), (JCAL_PT_ETA[7], [50])])
        events = []
        for plan in plans:
            self.words = [[] for _ in range(5)] + [[pack(0, 0, 0, 0, 0, 7)]]
            for position, (eta, pts) in enumerate(plan):
                self.jet(position, eta, pts)
            events.append(self.words)
        return events


class TopnTies(JetTies):
    """One event of topn_ties, with the track, cluster and muon placement of JetTies.

    Each event repeats a few pT values on tracks of both track links, on
    clusters and on muons, so equal values meet in the two halves of a beat and
    in different beats, and the list ends inside a run of equal values.
    """

    def event(self):
        values = sorted(int(value) for value in self.rng.choice(np.arange(30, 400), 4, False))
        phi = 0
        for value in values:
            for _ in range(int(self.rng.integers(2, 5))):
                self.track(value, int(self.rng.integers(-1100, 1101)), phi, z0=TIES_VERTEX_Z0)
                phi += 130
            for _ in range(int(self.rng.integers(1, 3))):
                self.cluster(value, int(self.rng.integers(1600, 1701)), phi)
                phi += 130
            if self.number % 2 == 0:
                self.muon(value, 1300, phi)
                phi += 130
        return self.words


def write(path, mode, seed, events, maker="dv/tests/gen_events.py"):
    # The first line names the generator and seed, then "events N" and six
    # lines per event, one per link: "L <count> <word> ...", words in hex
    with open(path, "w") as handle:
        handle.write(f"# made by {maker}, mode {mode}, seed {seed}\n")
        handle.write(f"events {len(events)}\n")
        for links in events:
            for words in links:
                handle.write(" ".join(["L", str(len(words))] + [f"{w:016x}" for w in words]))
                handle.write("\n")


# File name: generator, seed, events and configuration
MODES = {
    "full": ("full", 11, 40, "YmCfgFull"),
    "random": ("random", 12, 80, "YmCfgFull"),
    "saturated": ("saturated", 13, 30, "YmCfgFull"),
    "seam": ("seam", 14, 36, "YmCfgFull"),
    "reduced_full": ("full", 15, 40, "YmCfgReduced"),
    "reduced_random": ("random", 16, 80, "YmCfgReduced"),
    "jets": ("jets", 17, 60, "YmCfgFull"),
    "jets_seam": ("jets_seam", 18, 60, "YmCfgFull"),
    "jets_ties": ("jets_ties", 19, 24, "YmCfgFull"),
    "jets_saturated": ("jets_saturated", 20, 30, "YmCfgFull"),
    "ht_edges": ("ht_edges", 21, 30, "YmCfgFull"),
    "trkmet_pileup": ("trkmet_pileup", 22, 30, "YmCfgFull"),
    "trkmet_no_vertex": ("trkmet_no_vertex", 23, 30, "YmCfgFull"),
    "iso": ("iso", 24, 60, "YmCfgFull"),
    "iso_edges": ("iso_edges", 25, 30, "YmCfgFull"),
    "iso_seam": ("iso_seam", 26, 24, "YmCfgFull"),
    "topn_ties": ("topn_ties", 27, 24, "YmCfgFull"),
    "topn_few": ("topn_few", 28, 32, "YmCfgFull"),
    "taus": ("taus", 29, 64, "YmCfgFull"),
    "jcal_edges": ("jcal_edges", 30, 0, "YmCfgFull"),
}

# Case files whose clusters take their em bits from the generator itself
EXACT_EM = ("iso_edges", "iso_seam", "taus", "jcal_edges")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=str(pathlib.Path(__file__).parent / "cases"))
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    for name, (mode, seed, count, config) in MODES.items():
        generator = Generator(seed, link_caps(config))
        if mode == "jcal_edges":
            events = JcalEdges(generator.rng).events()
            count = len(events)
        elif mode in ("seam", "saturated", "jets_seam", "jets_ties", "ht_edges", "trkmet_pileup",
                    "trkmet_no_vertex", "iso_edges", "iso_seam", "topn_ties", "topn_few",
                    "taus"):
            events = [getattr(generator, mode)(number) for number in range(count)]
        else:
            events = [getattr(generator, mode)() for _ in range(count)]
        if mode not in EXACT_EM:
            mark_em(events, seed)
        write(out / f"{name}.txt", name, seed, events)
        print(f"gen_events: {name}.txt with {count} events (seed {seed}, {config})")


if __name__ == "__main__":
    main()
