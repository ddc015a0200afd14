#!/usr/bin/env python3
"""Timer firings against ack arrivals for frames in flight under the RTT estimator's rule.

A frame's sample is floor(arrival) - stamp, and its timer fires READ_AHEAD_US ticks before
stamp + RTO, with the RTO of the moment it was armed.
"""

import heapq
import math
import random

READ_AHEAD_US = 2
G = READ_AHEAD_US + 2
RTO_MIN = 200
RTO_MAX = 10000


class Specified:
    """SRTT in 1/8 us, RTTVAR in 1/4 us, RTO = ceil(SRTT8 / 8) + max(G, RTTVAR4 + lead)."""

    lead = READ_AHEAD_US

    def __init__(self):
        self.valid = False
        self.srtt8 = 0
        self.rttvar4 = 0

    def update(self, sample):
        if not self.valid:
            self.srtt8, self.rttvar4, self.valid = 8 * sample, 2 * sample, True
            return
        error = sample - (self.srtt8 >> 3)
        self.rttvar4 += abs(error) - (self.rttvar4 >> 2)
        self.srtt8 += sample - (self.srtt8 >> 3)

    def rto(self):
        if not self.valid:
            return RTO_MAX
        timeout = ((self.srtt8 + 7) >> 3) + max(G, self.rttvar4 + self.lead)
        return min(max(timeout, RTO_MIN), RTO_MAX)


class WithoutLead(Specified):
    """The same with RTO = ceil(SRTT8 / 8) + max(G, RTTVAR4)."""

    lead = 0


class WholeMicroseconds:
    """The earlier rule: SRTT and RTTVAR in whole us, RTO = SRTT + 4 RTTVAR."""

    def __init__(self):
        self.valid = False
        self.srtt = 0
        self.rttvar = 0

    def update(self, sample):
        if not self.valid:
            self.srtt, self.rttvar, self.valid = sample, sample >> 1, True
            return
        error = sample - self.srtt
        self.rttvar += (abs(error) - self.rttvar) >> 2
        self.srtt += error >> 3

    def rto(self):
        if not self.valid:
            return RTO_MAX
        return min(max(self.srtt + 4 * self.rttvar, RTO_MIN), RTO_MAX)


def run(rule, rtt, jitter, rate, duration, seed):
    """Frames at `rate` per us for `duration` us; counts after four round trips of warm-up."""
    rng = random.Random(seed)
    estimator = rule()
    acks = []
    now = rng.random()
    early = frames = 0
    closest = math.inf
    while now < duration:
        now += rng.expovariate(rate)
        while acks and acks[0][0] <= now:
            estimator.update(heapq.heappop(acks)[1])
        stamp = math.floor(now)
        arrival = now + rtt + rng.uniform(0, jitter)
        heapq.heappush(acks, (arrival, math.floor(arrival) - stamp))
        if now < 4 * rtt:
            continue
        margin = stamp + estimator.rto() - READ_AHEAD_US - arrival
        frames += 1
        early += margin <= 0
        closest = min(closest, margin)
    return early, frames, closest


def main():
    print("rule, RTT us, jitter us, frames per us: timers fired at or before the ack, closest firing after it")
    for rule in (Specified, WithoutLead, WholeMicroseconds):
        for rtt in (470.3, 300.0):
            for jitter in (0.0, 1.0, 2.0, 3.0):
                for rate in (2.09, 0.05):
                    early = frames = 0
                    closest = math.inf
                    for seed in range(1, 5):
                        duration = 20000 if rate > 1 else 200000
                        result = run(rule, rtt, jitter, rate, duration, seed)
                        early += result[0]
                        frames += result[1]
                        closest = min(closest, result[2])
                    print(f"{rule.__name__}, {rtt}, {jitter}, {rate}: {early} of {frames}, {closest:.2f} us")


if __name__ == "__main__":
    main()
