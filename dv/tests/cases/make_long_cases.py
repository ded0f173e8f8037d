#!/usr/bin/env python3
# Long directed cases

import os
import sys

MARK = "# Written by make_long_cases.py; edit the script, not this file"


# Name lines at their indices
def lines(names, indices, width):
    return [f"line {name} 0x{index:0{width}x}" for name, index in zip(names, indices)]


# Apply one command to many lines
def each(prefix, names):
    return [f"{prefix} {name}" for name in names]


# Name the ways of one set
def way_names(ways):
    return [f"V{way}" for way in range(ways)]


# Place a way in a set
def set_way_index(set_index, way, base=0):
    return base + way * 0x200 + set_index


# Take lines into a region and store to them
def dirty(agent, names, stored=None):
    return each(f"{agent} ro", names) + ["wait_idle"] + each(f"{agent} store", stored or names)


# Race writebacks against the allocation in three sets
def victim_writeback_race():
    sets = [0x20, 0x21, 0x22]
    name = {s: [f"S{s:02x}V{w}" for w in range(17)] for s in sets}
    text = [
        "# Filter victims whose owner writes them back at nearly the same time as the",
        "# allocation that makes them victims, in three sets with the allocation placed",
        "# before, among and after the writebacks",
        "enable 0",
    ]
    for s in sets:
        text += lines(name[s], [set_way_index(s, w) for w in range(17)], 4)
    for s in sets:
        text += ["", f"# set 0x{s:03x}: region 0 owns sixteen lines dirty"]
        text += dirty("r0", name[s][:16])
    a, b, c = (name[s] for s in sets)
    text += ["", "# allocate first, then write back the whole set", f"host rs {a[16]}", "wait 2"]
    text += each("r0 wb", a[:16]) + ["wait_idle"]
    text += ["", "# write back the whole set with the allocation among the writebacks"]
    text += each("r0 wb", b[:8]) + [f"host rs {b[16]}"] + each("r0 wb", b[8:16]) + ["wait_idle"]
    text += ["", "# write back the whole set with the allocation after the writebacks"]
    text += each("r0 wb", c[:16]) + [f"host rs {c[16]}", "wait_idle"]
    text += ["", "# read every line back from the host"]
    for s in sets:
        text += each("host rs", name[s][:16]) + ["wait_idle"]
    return text


# Race host reads against two quiesce walks
def quiesce_host_ru_race():
    names = [f"L{i}" for i in range(48)]
    text = [
        "# Host read-unique of every line a quiescing region owns, sent while the walk",
        "# runs, so host requests and walk transactions meet on lines near the pointer",
        "enable 1",
    ]
    text += lines(names, [3 + 10 * i for i in range(48)], 3)
    text += ["", "# region 1 owns 48 lines dirty, one every ten sets"]
    text += dirty("r1", names)
    text += ["", "# quiesce, wait 0 cycles, then the host reads every line uniquely", "quiesce 1"]
    text += each("host ru", names) + ["wait_region 1 isolated", "wait_idle"]
    text += ["", "# give the lines back to region 1 and dirty them again", "enable 1"]
    text += dirty("r1", names)
    text += ["", "# quiesce, wait 120 cycles, then the host reads every line uniquely"]
    text += ["quiesce 1", "wait 120"]
    text += each("host ru", names) + ["wait_region 1 isolated", "wait_idle"]
    return text


# Quiesce with a victim recall stalled
def quiesce_victim():
    names = way_names(17)
    text = [
        "# Quiesce while a victim slot names the region: the victim recall and the walk's",
        "# recalls wait at the stalled port, a host read-unique waits on the victim line,",
        "# and the region is isolated only after all of them",
        "enable 0 1",
    ]
    text += lines(names, [set_way_index(0x33, w) for w in range(17)], 4)
    text += ["", "# region 0 owns the sixteen lines of set 0x033 dirty"]
    text += dirty("r0", names[:16])
    text += [
        "",
        "# stall recalls, make a victim of one of them, then quiesce",
        "r0 stall snoop",
        "host rs V16",
        "wait 50",
        "quiesce 0",
        "wait 100",
        "",
        "# host and region 1 read lines of the set, the victim among them",
        "host ru V0",
        "host ru V1",
        "r1 ro V2",
        "r1 wp V3",
        "wait 1200",
        "",
        "# let the recalls through",
        "r0 unstall snoop",
        "wait_region 0 isolated",
        "wait_idle",
        "",
        "# read the set back",
    ]
    text += each("host rs", names[4:16]) + ["wait_idle"]
    return text


# Fill the victim buffer in 28 sets
def victim_buffer_full():
    sets = range(28)
    name = {s: [f"S{s}W{w}" for w in range(17)] for s in sets}
    text = [
        "# Victim buffer full while every victim snoop is stalled at the host port:",
        "# allocations queue in the allocation FIFO and region reads park on victim lines",
        "enable 0 1",
    ]
    for s in sets:
        text += lines(name[s], [set_way_index(s, w, 0x100) for w in range(17)], 4)
    text += ["", "# the host fills 28 sets with sixteen lines each"]
    for s in sets:
        text += each("host rs", name[s][:16]) + ["wait_idle"]
    text += ["", "# stall snoops and allocate one more line in every set", "host stall snoop"]
    text += [f"host rs {name[s][16]}" for s in sets] + ["wait 300"]
    text += ["", "# regions read lines of the first sets, some of them victims"]
    for s in range(4):
        text += [f"r0 ro {name[s][0]}", f"r1 ro {name[s][1]}"]
    text += ["wait 300", "", "# let the snoops through", "host unstall snoop", "wait_idle"]
    text += ["", "# read back what the regions own"]
    text += [f"host rs {name[s][0]}" for s in range(4)] + ["wait_idle"]
    return text


# Time out one region while another drains
def timeout_during_drain():
    names = [f"L{i}" for i in range(64)]
    text = [
        "# Region 1 times out on a host recall while region 0 is mid-drain with slow recall",
        "# answers. Region 1 fails, and region 0's drain runs on to isolation.",
        "enable 0 1 2",
        "line X 0x1a0",
        "line Y 0x1a2",
    ]
    text += lines(names, [0x20 + 7 * i for i in range(64)], 3)
    text += ["", "# region 0 owns 64 lines dirty across the sets, region 1 owns X and Y"]
    text += each("r0 ro", names) + ["r1 ro X", "r1 ro Y", "wait_idle"]
    text += each("r0 store", names) + ["r1 store X"]
    text += [
        "",
        "# quiesce region 0 with recall answers 1,500 cycles late, so the drain takes several",
        "# rounds of walk recalls",
        "r0 delay snoop 1500",
        "quiesce 0",
        "wait 500",
        "",
        "# region 1 stops answering recalls and the host reads its line",
        "r1 hold snoop",
        "host rs X",
        "wait 1000",
        "r2 ro Y",
        "",
        "# region 1 fails about 4,100 cycles after the recall while region 0 still drains",
        "wait_region 1 failed",
        "wait_region 0 isolated",
        "wait_idle",
        "expect_reg r0.STATE 0x10",
        "expect_reg r1.STATE 0x13",
        "expect_reg r2.STATE 0x11",
        "",
        "# X and Y read back poisoned, region 0's lines read back with its data",
        "host rs X",
        "host ru Y",
        "host rs L0",
        "host rs L21",
        "host rs L42",
        "host rs L63",
        "r2 ro L7",
        "wait_idle",
    ]
    return text


# Fail one of two regions sharing the walk
def walk_join_fail():
    first = [f"A{i}" for i in range(12)]
    second = [f"B{i}" for i in range(6)]
    text = [
        "# Two regions share the walk; region 1 stops answering its recalls and fails",
        "# mid-pass, and region 0's drain runs on to isolation",
        "timeout 800",
        "enable 0 1 2",
    ]
    text += lines(first, [0x11 + 40 * i for i in range(12)], 3)
    text += lines(second, [0x25 + 80 * i for i in range(6)], 3)
    text += ["", "# region 0 owns twelve lines dirty, region 1 six lines"]
    text += each("r0 ro", first) + each("r1 ro", second) + ["wait_idle"]
    text += each("r0 store", first) + each("r1 store", second[::2])
    text += [
        "",
        "# quiesce region 0 with slow answers, then region 1, which answers nothing",
        "r0 delay snoop 700",
        "r1 hold snoop",
        "quiesce 0",
        "wait 100",
        "quiesce 1",
        "",
        "# region 2 reads a line of region 1 while the walk runs",
        "wait 100",
        "r2 ro B3",
        "wait_region 1 failed",
        "wait_region 0 isolated",
        "wait_idle",
        "expect_reg r0.STATE 0x10",
        "expect_reg r1.STATE 0x13",
        "expect_reg r2.STATE 0x11",
        "",
        "# region 0's lines hold its data, region 1's lines are poisoned",
    ]
    text += each("host rs", first + [b for b in second if b != "B3"]) + ["wait_idle"]
    return text


# Make victims of a failed region
def victim_of_failed_region():
    names = way_names(17)
    text = [
        "# Filter victims owned by a failed region, before its scrub reaches them: the",
        "# victim is treated as lost without a recall",
        "timeout 300",
        "enable 0 1",
    ]
    text += lines(names, [set_way_index(0x1c7, w) for w in range(17)], 4) + ["line X 0x0c7"]
    text += ["", "# region 0 owns set 0x1c7 and X, then stops answering; a host read of X fails it"]
    text += dirty("r0", names[:16] + ["X"], names[0:16:3])
    text += [
        "r0 hold snoop",
        "host rs X",
        "wait_region 0 failed",
        "",
        "# allocate in the full set at once, and read a few of its lines",
        "host rs V16",
        "r1 ro V0",
        "r1 ro V1",
        "host rs V2",
        "wait_idle",
        "",
        "# read the rest after the scrub",
        "wait 3000",
    ]
    text += each("host rs", names[3:16]) + ["wait_idle"]
    return text


# List the cases
CASES = [
    victim_writeback_race,
    quiesce_host_ru_race,
    quiesce_victim,
    victim_buffer_full,
    timeout_during_drain,
    walk_join_fail,
    victim_of_failed_region,
]

# Pick the output folder
folder = sys.argv[1] if len(sys.argv) > 1 else os.path.dirname(os.path.abspath(__file__))
os.makedirs(folder, exist_ok=True)

# Write each case with the mark after its title comment
for case in CASES:
    text = case()
    title_end = 0
    while title_end < len(text) and text[title_end].startswith("#"):
        title_end += 1
    path = os.path.join(folder, case.__name__ + ".case")
    with open(path, "w") as out:
        out.write("\n".join(text[:title_end] + [MARK] + text[title_end:]) + "\n")
    print(f"wrote {path} ({len(text) + 1} lines)")
