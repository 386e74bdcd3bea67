import argparse
import sys


def read_packets(path):
    """Packets per carrier from a harness dump: a '# carrier C ...' line, then the words."""
    packets = {}
    current = None
    with open(path) as lines:
        for line in lines:
            line = line.strip()
            if line.startswith("# carrier"):
                current = []
                packets.setdefault(int(line.split()[2]), []).append(current)
            elif line and current is not None:
                current.append(tuple(int(value) for value in line.split()))
    return packets


def main(argv=None):
    parser = argparse.ArgumentParser(description="Check that two harness runs delivered the same "
                                                 "packets on the listed carriers.")
    parser.add_argument("first")
    parser.add_argument("second")
    parser.add_argument("carriers", help="file with the carrier numbers to compare")
    args = parser.parse_args(argv)
    with open(args.carriers) as lines:
        carriers = [int(word) for line in lines if not line.startswith("#") for word in line.split()]
    if not carriers:
        print("ERROR: no carrier to compare")
        return 1
    first = read_packets(args.first)
    second = read_packets(args.second)
    errors = 0
    for carrier in carriers:
        a = first.get(carrier, [])
        b = second.get(carrier, [])
        if not a:
            errors += 1
            print("ERROR: carrier %d delivered nothing in the first run" % carrier)
        elif a != b:
            errors += 1
            differing = sum(1 for x, y in zip(a, b) if x != y)
            print("ERROR: carrier %d: %d and %d packets, %d of the common ones differ"
                  % (carrier, len(a), len(b), differing))
        else:
            print("carrier %d: %d identical packets" % (carrier, len(a)))
    if errors:
        print("TEST FAILED with %d carriers differing" % errors)
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
