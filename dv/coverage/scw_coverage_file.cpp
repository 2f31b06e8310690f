// ============================================================================
// scw_coverage_file.cpp : move each run's coverage file into the data folder
// ============================================================================

#include <sys/stat.h>
#include <unistd.h>

#include <cstdio>
#include <cstdlib>
#include <ctime>
#include <string>

namespace {

// Every run of a bench writes coverage.dat in its working folder, so a later
// run of the same bench would overwrite it. After main() has written the
// file, it is moved to SCW_COVERAGE_DIR under a name of its own. A file older
// than this run is left alone, because a run that stopped early wrote none.
class CoverageFileMover {
  public:
    CoverageFileMover() : start_(std::time(nullptr)) {}

    ~CoverageFileMover() {
        const char* folder = std::getenv("SCW_COVERAGE_DIR");
        if (folder == nullptr || *folder == '\0') return;
        struct stat info;
        if (stat("coverage.dat", &info) != 0 || info.st_mtime < start_) return;

        // Program name from the executable link
        char path[4096];
        const ssize_t length = readlink("/proc/self/exe", path, sizeof(path) - 1);
        std::string program = "bench";
        if (length > 0) {
            path[length] = '\0';
            program = path;
            program = program.substr(program.find_last_of('/') + 1);
        }

        mkdir(folder, 0777);
        const std::string target = std::string(folder) + "/" + program + "-"
                                   + std::to_string(getpid()) + "-"
                                   + std::to_string(start_) + ".dat";
        if (std::rename("coverage.dat", target.c_str()) != 0) {
            std::fprintf(stderr, "coverage: cannot move coverage.dat to %s\n", target.c_str());
        }
    }

  private:
    std::time_t start_;
};

CoverageFileMover mover;

}  // namespace
