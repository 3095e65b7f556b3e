"""System case: the discriminator and the analyzer joined as a broadcast beside a readout."""

import os

import numpy as np

from .. import cases as top_cases
from .. import generator as pulses
from . import files
from . import generator as gen
from . import spec
from .cases import Case

LENGTH = 60000
CHAIN_RATE_HZ = 2e6
EFFICIENCY = 0.75
DIE_AWAY_NS = 20.0
GAMMA_RATE_PER_CHANNEL_HZ = 200e3
READY_PERCENT = 50
ANALYZER_CONFIG = dict(predelay=2, gate=50, long_delay=500, rossi_shift=3)


class SystemCase:
    """Discriminator stimulus and commands, with the analyzer's own commands beside them."""

    def __init__(self, seed):
        self.seed = seed
        self.top = top_cases.Case("system_correlated", LENGTH, seed)
        self.analyzer = Case("system_correlated", seed, kind="system")

    def build(self):
        rng = np.random.default_rng([self.seed, 77])
        channels = range(16)

        # Discriminator: thresholds loaded, all channels running, readout ready half the time
        self.top.start(channels)
        self.top.cmds.ready(READY_PERCENT)
        start, stop = 3000, LENGTH - 3000

        # Neutron pulses at fission-chain times, gammas as Poisson trains
        chains = gen.fission_chains(rng, CHAIN_RATE_HZ, start * gen.UNITS, (stop - start) * gen.UNITS,
                                    EFFICIENCY, DIE_AWAY_NS)
        for event in chains:
            amplitude = top_cases.log_uniform(rng, 300, 8000)
            self.top.stim.pulse(event.channel, event.time / gen.UNITS, amplitude, pulses.NEUTRON)
        rate_per_sample = GAMMA_RATE_PER_CHANNEL_HZ * pulses.SAMPLE_NS * 1e-9
        for channel in channels:
            self.top.stim.poisson(channel, start, stop, rate_per_sample, (200, 8000), neutron_share=0.0)
        self.top.finish(channels, LENGTH - 1500)

        # Analyzer: one cycle over the whole stimulus, then every counter and bin
        analyzer = self.analyzer
        analyzer.at(8)
        analyzer.start_cycle(preset=LENGTH - 2000, **ANALYZER_CONFIG)
        analyzer.at(LENGTH + 1000)
        analyzer.read(spec.STATUS)
        analyzer.read_counters()
        analyzer.read_histograms()
        analyzer.read(spec.STATUS)
        analyzer.cmds.end()
        analyzer.meta["checks"] = ["broadcast beside a readout with random back-pressure",
                                   "analyzer model on the records the readout took"]
        analyzer.meta["chains"] = len(chains)
        return self

    def save(self, folder):
        os.makedirs(folder, exist_ok=True)
        self.top.meta.update({"kind": "system", "exact": True, "analyzer_checks": self.analyzer.meta["checks"]})
        self.top.save(folder)
        self.analyzer.plan()
        self.analyzer.cmds.save(os.path.join(folder, "analyzer_cmds.txt"))
        meta = dict(self.top.meta)
        meta["analyzer_end"] = self.analyzer.cmds.clock
        files.write_case_json(os.path.join(folder, "case.json"), meta)


def system_correlated(seed=1):
    return SystemCase(seed).build()
