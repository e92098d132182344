"""PRE of the servo frame case 'noise'."""

import sys

import frame_case

if __name__ == "__main__":
    sys.argv += ["--scenario", "noise"]
    frame_case.main()
