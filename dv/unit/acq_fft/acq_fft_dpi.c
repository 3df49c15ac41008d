/* ============================================================================
 * acq_fft_dpi.c : runs the case generator for the transform testbench
 * ============================================================================ */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define FOLDER_SIZE 64
#define COMMAND_SIZE 512

static char folder[FOLDER_SIZE];

/* Returns the folder holding the case, or an empty string on any failure. */
const char *acq_fft_generate(const char *arguments)
{
    char command[COMMAND_SIZE];
    int written;

    strcpy(folder, "/tmp/kg_acq_fft_XXXXXX");
    if (mkdtemp(folder) == NULL) {
        return "";
    }
    written = snprintf(command, sizeof command,
                       "python3 dv/unit/acq_fft/acq_fft_cases.py --out %s %s",
                       folder, arguments);
    if (written < 0 || written >= (int)sizeof command || system(command) != 0) {
        return "";
    }
    return folder;
}

void acq_fft_remove(const char *path)
{
    char command[COMMAND_SIZE];

    if (strncmp(path, "/tmp/kg_acq_fft_", 16) != 0) {
        return;
    }
    snprintf(command, sizeof command, "rm -rf '%s'", path);
    if (system(command) != 0) {
        fprintf(stderr, "acq_fft_remove: could not remove %s\n", path);
    }
}

#ifdef __cplusplus
}
#endif
