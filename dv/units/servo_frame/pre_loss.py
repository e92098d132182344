"""PRE of the servo frame case 'loss'."""

import sys

import frame_case

if __name__ == "__main__":
    sys.argv += ["--scenario", "loss"]
    frame_case.main()
