"""A job's end marker arrives with 16 write bursts awaiting their responses, one of them SLVERR."""

SEED = 530
N = 256


def build(scenario):
    scenario.memory_profile(0)
    scenario.setup_ring(0, size=2)
    moduli = scenario.moduli(4)

    # Sixteen output tiles, so the last write fills the response queue
    job = scenario.lincomb(N, moduli)
    tile = job.groups[2].tile(0, 2, 1)
    scenario.error_range(tile, tile + 255, 2)

    # Hold every write response until all sixteen are outstanding
    scenario.hold_port(total=16, writes=16, hold_writes=True, wait=False)
    scenario.submit(0, [job])
    scenario.wait_frozen()
    scenario.idle(200)
    scenario.release_port(spread=100)
    scenario.wait(0)
