"""SLVERR and DECERR on table, data, key and write traffic of each operation, clean jobs between."""

SEED = 521
N = 256


def tile_error(scenario, address, response):
    scenario.error_range(address, address + 255, response)


def build(scenario):
    scenario.memory_profile(1)
    scenario.setup_ring(0, size=5)
    moduli = scenario.moduli(8)
    jobs = []

    # Table: a middle burst of a 304-row BCONV table, and the last row of a KSIP table
    sources = scenario.moduli(32, exclude=moduli)
    job = scenario.bconv(64, sources, sources + moduli + scenario.moduli(24, exclude=moduli + sources))
    scenario.error_range(job.descriptor.table_addr + 0x600, job.descriptor.table_addr + 0x61F, 2)
    jobs.append(job)
    job = scenario.ksip(N, moduli[:5], 2)
    scenario.error_range(job.descriptor.table_addr + 64, job.descriptor.table_addr + 95, 3)
    jobs += [job, scenario.lincomb(N, moduli[:3])]

    # Data reads: BCONV source limb 2 tile 1, LINCOMB operand b limb 1 tile 3, KSIP digit 1
    job = scenario.bconv(N, moduli[:3], moduli[3:])
    tile_error(scenario, job.groups[0].tile(0, 2, 1), 2)
    jobs += [job, scenario.bconv(N, moduli[:3], moduli[3:])]
    job = scenario.lincomb(N, moduli[:3])
    tile_error(scenario, job.groups[0].tile(1, 1, 3), 3)
    jobs += [job, scenario.lincomb(N, moduli[:3])]
    job = scenario.ksip(N, moduli[:3], 3)
    tile_error(scenario, job.groups[0].tile(1, 0, 2), 2)
    jobs += [job, scenario.ksip(N, moduli[:3], 3)]

    # Key reads: b of digit 2 and a of digit 0
    job = scenario.ksip(N, moduli[:3], 3)
    tile_error(scenario, job.groups[1].tile(4, 1, 0), 3)
    jobs.append(job)
    job = scenario.ksip(N, moduli[:2], 2)
    tile_error(scenario, job.groups[1].tile(1, 1, 3), 2)
    jobs += [job, scenario.ksip(N, moduli[:2], 2)]

    # Write responses: first, middle and last output tile
    job = scenario.bconv(N, moduli[:2], moduli[2:])
    tile_error(scenario, job.groups[2].tile(0, 0, 0), 2)
    jobs.append(job)
    job = scenario.ksip(N, moduli[:3], 2)
    tile_error(scenario, job.groups[2].tile(1, 1, 2), 3)
    jobs.append(job)
    job = scenario.lincomb(N, moduli[:3])
    tile_error(scenario, job.groups[2].tile(0, 2, 3), 2)
    jobs += [job, scenario.lincomb(N, moduli[:3]), scenario.bconv(N, moduli[:2], moduli[2:])]

    scenario.submit(0, jobs)
    scenario.wait(0)
