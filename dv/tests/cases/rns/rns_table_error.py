"""TABLE_ERROR for each table rule, with reserved words that break them ignored, and good jobs between."""

SEED = 520
N = 64
TOP = (1 << 32) - 1


def lincomb_table(scenario, moduli):
    return scenario.lincomb_table(moduli, [1, 2, 3], [4, 5, 6])


def build(scenario):
    scenario.setup_ring(0, size=5)
    moduli = scenario.moduli(3)
    jobs = []

    # Modulus even, below 3 or at least 2^31, each in the last record
    for value in (4, 1, 0, 2, 1 << 31, (1 << 31) + 1, TOP):
        table = lincomb_table(scenario, moduli)
        table[8] = value
        table[9] = (-pow(value, -1, 1 << 32)) % (1 << 32) if value % 2 else 0
        jobs.append(scenario.lincomb(N, moduli, table=table))

    # p' not matching p, in a KSIP and in a BCONV target record
    table = scenario.ksip_table(moduli)
    table[5] ^= 0x100
    jobs.append(scenario.ksip(N, moduli, 1, table=table))
    table = scenario.bconv_table(moduli[:1], moduli[1:])
    table[9] = 0
    jobs.append(scenario.bconv(N, moduli[:1], moduli[1:], table=table))

    # Constants at or above their modulus: u', v', c' and w'
    for word, value in ((2, moduli[0]), (7, TOP), (11, moduli[2])):
        table = lincomb_table(scenario, moduli)
        table[word] = value
        jobs.append(scenario.lincomb(N, moduli, table=table))
    table = scenario.bconv_table(moduli[:2], moduli[2:])
    table[6] = moduli[1]
    jobs.append(scenario.bconv(N, moduli[:2], moduli[2:], table=table))
    sources, targets = scenario.moduli(9), moduli
    table = scenario.bconv_table(sources, targets)
    # Matrix of target 2 starts at row ceil(12 / 2) + 2 * 2; w'_8,2 is word 0 of its second row
    table[8 * (6 + 2 * 2 + 1)] = targets[2] + 2
    jobs.append(scenario.bconv(N, sources, targets, table=table))

    # Reserved words out of range change nothing
    table = lincomb_table(scenario, moduli[:1])
    table[3] = TOP
    table[4:8] = [2, 0, TOP, TOP]
    jobs.append(scenario.lincomb(N, moduli[:1], operands=1, table=table))
    table = scenario.bconv_table(sources, targets)
    for record in range(9):
        table[4 * record + 3] = TOP
    for record in range(9, 12):
        table[4 * record + 2:4 * record + 4] = [TOP, TOP]
    for target in range(3):
        row = 6 + 2 * target + 1
        table[8 * row + 1:8 * row + 8] = [TOP] * 7
    jobs.append(scenario.bconv(N, sources, targets, table=table))
    for k in range(0, len(jobs), 16):
        scenario.submit(0, jobs[k:k + 16])
        scenario.wait(0)
