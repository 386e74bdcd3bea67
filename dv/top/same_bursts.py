import argparse
import sys


def read_bursts(path):
    """Bursts per channel from a harness dump.

    Each burst is a '# channel C ...' line followed by its tdata, tuser and tlast lines.
    """
    bursts = {}
    current = None
    with open(path) as lines:
        for line in lines:
            line = line.strip()
            if line.startswith("# channel"):
                current = []
                bursts.setdefault(int(line.split()[2]), []).append(current)
            elif line and current is not None:
                current.append(tuple(int(field) for field in line.split()))
    return bursts


def main(argv=None):
    parser = argparse.ArgumentParser(description="Check that two harness runs delivered the same "
                                                 "bursts on the listed channels.")
    parser.add_argument("first")
    parser.add_argument("second")
    parser.add_argument("channels", help="file with the channel numbers to compare")
    args = parser.parse_args(argv)

    with open(args.channels) as lines:
        channels = [int(word) for line in lines if not line.startswith("#")
                    for word in line.split()]
    if not channels:
        print("ERROR: no channel to compare")
        return 1
    first = read_bursts(args.first)
    second = read_bursts(args.second)
    errors = 0
    for ch in channels:
        a = first.get(ch, [])
        b = second.get(ch, [])
        if a != b:
            errors += 1
            differing = sum(1 for x, y in zip(a, b) if x != y)
            print("ERROR: channel %d: %d and %d bursts, %d of the common ones differ"
                  % (ch, len(a), len(b), differing))
        else:
            print("channel %d: %d identical bursts" % (ch, len(a)))
    if errors:
        print("TEST FAILED with %d channels differing" % errors)
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
