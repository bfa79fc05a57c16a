#define N 64

static int data[N];
static int sorted[N];
static char text[] = "the quick brown fox jumps over the lazy dog";

static unsigned next_random(unsigned *state)
{
  *state = *state * 1103515245u + 12345u;
  return *state >> 16;
}

static int string_length(const char *s)
{
  int n = 0;

  while (s[n] != 0)
    n++;
  return n;
}

int main(void)
{
  unsigned state = 7;
  int sum = 0;

  for (int i = 0; i < N; i++)
    data[i] = next_random(&state) & 1023;

  for (int i = 0; i < N; i++)
    sorted[i] = data[i];
  for (int i = 0; i < N - 1; i++)
    for (int j = 0; j < N - 1 - i; j++)
      if (sorted[j] > sorted[j + 1]) {
        int t = sorted[j];

        sorted[j] = sorted[j + 1];
        sorted[j + 1] = t;
      }
  for (int i = 0; i < N - 1; i++)
    if (sorted[i] > sorted[i + 1])
      return 1;

  for (int i = 0; i < N; i++)
    for (int j = 0; j < 8; j++)
      sum += (data[i] >> j) & 1;

  int k = 0;
  do {
    sum ^= k * 3;
    k++;
  } while (k < 100);

  int vowels = 0;
  for (const char *p = text; *p; p++)
    switch (*p) {
    case 'a':
    case 'e':
    case 'i':
    case 'o':
    case 'u':
      vowels++;
      break;
    default:
      break;
    }
  if (vowels != 11 || string_length(text) != 43)
    return 2;

  return sum == 0;
}
