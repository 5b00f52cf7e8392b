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


def pack(pt, eta, phi, z0=0, charge=0, quality=0):
    word = int(pt) & 0x3FFF
    word |= (int(eta) & 0xFFF) << 14
    word |= (int(phi) & 0xFFF) << 26
    word |= (int(z0) & 0x3FF) << 38
    word |= (int(charge) & 1) << 48
    word |= (int(quality) & 7) << 49
    return word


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


def write(path, mode, seed, events):
    # The first line names the generator and seed, then "events N" and six
    # lines per event, one per link: "L <count> <word> ...", words in hex
    with open(path, "w") as handle:
        handle.write(f"# made by dv/tests/gen_events.py, mode {mode}, seed {seed}\n")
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
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=str(pathlib.Path(__file__).parent / "cases"))
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    for name, (mode, seed, count, config) in MODES.items():
        generator = Generator(seed, link_caps(config))
        if mode == "seam":
            events = [generator.seam(number) for number in range(count)]
        elif mode == "saturated":
            events = [generator.saturated(number) for number in range(count)]
        else:
            events = [getattr(generator, mode)() for _ in range(count)]
        write(out / f"{name}.txt", name, seed, events)
        print(f"gen_events: {name}.txt with {count} events (seed {seed}, {config})")


if __name__ == "__main__":
    main()
