"""PRE of the servo frame case 'random'."""

import sys

import frame_case

if __name__ == "__main__":
    sys.argv += ["--scenario", "random"]
    frame_case.main()
