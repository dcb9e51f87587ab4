#include <errno.h>
#include <fcntl.h>
#include <signal.h>
#include <stdio.h>
#include <string.h>
#include <sys/resource.h>
#include <sys/time.h>
#include <sys/wait.h>
#include <time.h>
#include <unistd.h>

#ifdef __cplusplus
#define DPI_EXPORT extern "C"
#else
#define DPI_EXPORT
#endif

static char test_name[256];
static char test_out[1024];

static double seconds(struct timeval t) { return (double)t.tv_sec + (double)t.tv_usec / 1e6; }

static double now(void) {
  struct timespec t;
  clock_gettime(CLOCK_MONOTONIC, &t);
  return (double)t.tv_sec + (double)t.tv_nsec / 1e9;
}

// Runs each test of the plan (name, processor time limit, log, output folder) in a copy of this
// process, one after another. A copy returns its test name, and the original returns "" at the
// end. Each result line holds the name, exit status, wall-clock and processor seconds, and the
// length of the bring-up output.
DPI_EXPORT const char *tsn_tb_fork_plan(const char *plan, const char *results) {
  static char lines[256][2400];
  int count = 0;
  long head;
  FILE *file = fopen(plan, "r");

  if (file == NULL) {
    printf("FAIL cannot open the plan %s: %s\n", plan, strerror(errno));
    return "";
  }
  while (count < 256 && fgets(lines[count], sizeof lines[count], file) != NULL) count++;
  fclose(file);
  file = fopen(results, "w");
  if (file == NULL) {
    printf("FAIL cannot open the results %s: %s\n", results, strerror(errno));
    return "";
  }
  fclose(file);

  // the output of the bring-up, which each test log starts with
  fflush(NULL);
  head = ftell(stdout);

  for (int k = 0; k < count; k++) {
    char name[256], log[1024], dir[1024];
    long limit;
    double start;
    pid_t pid;
    int status, code;
    struct rusage usage;

    if (sscanf(lines[k], "%255s %ld %1023s %1023s", name, &limit, log, dir) != 4) continue;

    // unwritten output would otherwise be written once more by the copy
    fflush(NULL);
    start = now();
    pid = fork();

    if (pid == 0) {
      struct rlimit cpu = {(rlim_t)limit, (rlim_t)limit};
      int fd = open(log, O_WRONLY | O_CREAT | O_TRUNC, 0644);
      if (fd < 0) _exit(126);
      dup2(fd, STDOUT_FILENO);
      dup2(fd, STDERR_FILENO);
      close(fd);
      setrlimit(RLIMIT_CPU, &cpu);
      alarm((unsigned)(4 * limit));
      snprintf(test_name, sizeof test_name, "%s", name);
      snprintf(test_out, sizeof test_out, "%s", dir);
      return test_name;
    }

    memset(&usage, 0, sizeof usage);
    if (pid < 0) {
      code = 125;
    } else {
      while (wait4(pid, &status, 0, &usage) < 0 && errno == EINTR) {
      }
      // the same codes as ulimit -t and timeout give a run of its own
      if (WIFEXITED(status)) code = WEXITSTATUS(status);
      else if (WTERMSIG(status) == SIGALRM) code = 124;
      else code = 128 + WTERMSIG(status);
    }

    file = fopen(results, "a");
    if (file == NULL) continue;
    fprintf(file, "%s %d %.0f %.0f %ld\n", name, code, now() - start,
            seconds(usage.ru_utime) + seconds(usage.ru_stime), head);
    fclose(file);
  }
  return "";
}

DPI_EXPORT const char *tsn_tb_fork_out(void) { return test_out; }
